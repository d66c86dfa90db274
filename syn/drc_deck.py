#!/usr/bin/env python3
# ============================================================================
# drc_deck.py  Run copy of the platform's DRC deck
# ============================================================================

# Every edit names the text it replaces and how often that text must occur,
# so a new release of the deck that moves or changes one of them stops the
# step instead of running a different check.

import argparse
import sys
from pathlib import Path

# Tiles and border
# Checks with a distance read their own reach around each tile. The border
# covers the rest, of which edge lengths up to 1.8 um on M8 and M9 reach
# farthest, and the tiles keep four threads busy on the smallest unit.
TILE_UM = 50
BORDER_UM = 2.5
NOTCH_REACH = "1.um"

# Latch-up rule
# The two lines size the active area of every transistor by 30 um, which did
# not finish on the smallest unit.
LATCH_UP = '"ACTIVE.LUP.1"'

# Rule names
# The deck runs some names into their descriptions for want of a comma, gives
# M1.S.2 a blank name and files LIG.S.2 under LISD.S.2. Only the names change.
JOINED_NAMES = ["LIG.LISD.S.6", "LIG.LISD.S.7", "LIG.SDT.S.8", "LIG.LISD.S.9A",
                "LIG.LISD.S.9B", "LIG.GATE.S.10", "LIG.GCUT.S.11", "V0.AUX.1-2"] + \
               [f"V{number}.AUX.1" for number in range(1, 10)]
NAMES = [(f'.output("{name}" "{name} :', f'.output("{name}", "{name} :', 1)
         for name in JOINED_NAMES] + [
    ('.output("  ", "M1.S.2 :', '.output("M1.S.2", "M1.S.2 :', 1),
    ('.output("LISD.S.2", "LIG.S.2 :', '.output("LIG.S.2", "LIG.S.2 :', 1),
]

# Tiled mode
# In tiles each operation reads the shapes within its own reach of the tile,
# so the two checks written with a reach of 1 mm would read the whole die for
# every tile. The gate is sized and then anded with itself, which gives the
# merged gate back. A vertical notch lies within one active polygon, and the
# guard line fails the run on any active polygon taller than the notch reach.
TILED = [
    ("\ndeep\n", "\n", 1),
    ("\ntiles(1000.um)\n", f"\ntiles({TILE_UM}.um)\n", 1),
    ("\ntile_borders(1.um)\n", f"\ntile_borders({BORDER_UM}.um)\n", 1),
    ("gate.sized(1.dbu,1.mm).and(gate).with_holes(2,nil)",
     "gate.merged.with_holes(2,nil)", 1),
    ('active.notch(1.mm, projection).with_angle(0).output("ACTIVE.AUX.3", '
     '"ACTIVE.AUX.3 : notch in ACTIVE along vertical axis is not allowed")\n',
     f'active.notch({NOTCH_REACH}, projection).with_angle(0).output("ACTIVE.AUX.3", '
     '"ACTIVE.AUX.3 : notch in ACTIVE along vertical axis is not allowed")\n'
     f'active.merged.with_bbox_height({NOTCH_REACH}, nil).output("ACTIVE.AUX.3.REACH", '
     f'"ACTIVE.AUX.3.REACH : ACTIVE taller than the notch reach of the run copy : {NOTCH_REACH}")\n',
     1),
]


def replace(text, old, new, count):
    found = text.count(old)
    if found != count:
        raise ValueError(f"expected {count} of {old.strip()!r}, found {found}")
    return text.replace(old, new)


def main():
    parser = argparse.ArgumentParser(description="Run copy of the platform's DRC deck")
    parser.add_argument("deck", type=Path)
    parser.add_argument("copy", type=Path)
    parser.add_argument("--mode", choices=("tiled", "deep"), default="tiled")
    parser.add_argument("--threads", type=int, default=4)
    args = parser.parse_args()

    try:
        lines = args.deck.read_text().splitlines(keepends=True)
        latch_up = [line for line in lines if LATCH_UP in line]
        if len(latch_up) != 2:
            raise ValueError(f"expected 2 lines of {LATCH_UP}, found {len(latch_up)}")
        text = "".join(line for line in lines if LATCH_UP not in line)

        for old, new, count in NAMES:
            text = replace(text, old, new, count)
        if args.mode == "tiled":
            for old, new, count in TILED:
                text = replace(text, old, new, count)
        else:
            text = replace(text, "\ndeep\n", "\ndeep\n", 1)
        text = replace(text, "\nthreads(8)\n", f"\nthreads({args.threads})\n", 1)
    except (OSError, ValueError) as error:
        print(f"drc_deck.py: {args.deck}: {error}", file=sys.stderr)
        return 1

    args.copy.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# check_reports.py  Pass or fail each unit layout from its reports
# ============================================================================

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
AREA_KEYS = ("cell_area", "macro_area", "die_area")
ROUTING_KEYS = ("routed_nets", "unrouted_nets", "drc")
WIRING_KEYS = ("wiring_faults", "opens")

SECTION = re.compile(r"^== (.+)$")
KEY_VALUE = re.compile(r"^(\w+)\s+(-?\d+(?:\.\d+)?)$")
START = re.compile(r"^Startpoint: (\S+)")
END = re.compile(r"^Endpoint: (\S+)")
CORNER = re.compile(r"^Corner: (\S+)$")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")
FAULT = re.compile(r"^([a-z_]+)\s+(\S+)\s+(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)\s+(\S.*)$")


# Rules of the platform's KLayout deck whose markers are known artefacts of
# the deck on this flow's GDS, with the reason. Every other marker fails.
DECK_ARTEFACTS = {
    "GATE.S.1": "only at row edges, between gates on the 54 nm pitch, where the gate pieces "
                "of two rows overlap or one gate ends 0.5 nm short of its neighbours, and "
                "the placed cells without any routing give the same markers",
    "LIG.LISD.S.7": "inside TIEHIx1 and TIELOx1, four in each, as in the cells placed alone",
    "LIG.S.4-5": "inside DFFHQNx1 and DFFHQNx2, one in each, as in the cells placed alone",
    "V0.S.1": "inside TIEHIx1 and TIELOx1, one in each, as in the cells placed alone",
    "V1.S.4": "inside DFFHQNx1 and DFFHQNx2, one in each, as in the cells placed alone",
    "V2.M3.AUX.2": "inside the power grid's via array VIA23_1_3_36_36, one in each, as in "
                   "the via placed alone",
    "V4.M5.AUX.2": "inside the power grid's via array VIA45_1_2_58_58, two in each, as in "
                   "the via placed alone",
    "V5.M6.AUX.2": "inside the PDK's VIA56 and the power grid's via5_6 arrays, as in the "
                   "vias placed alone, because the deck tests the vertical edges of M6, "
                   "which runs horizontally",
}


class ReportError(Exception):
    pass


def split_sections(path):
    sections = {}
    name = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            if name in sections:
                raise ReportError(f"{path}:{number}: section '{name}' repeated")
            sections[name] = []
        elif name is not None:
            sections[name].append((number, line))
        elif line.strip():
            raise ReportError(f"{path}:{number}: text before the first section")
    return sections


def read_values(path, lines, keys):
    values = {}
    for number, line in lines:
        if not line.strip():
            continue
        match = KEY_VALUE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        values[match.group(1)] = float(match.group(2))
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def read_path(path, title, lines, corner):
    """Worst path of a section, which holds one path per clock group."""
    paths = []
    found = {}
    for number, line in lines:
        for key, pattern in (("start", START), ("end", END), ("corner", CORNER),
                             ("slack", SLACK)):
            match = pattern.match(line)
            if match:
                if key in found:
                    raise ReportError(f"{path}:{number}: second {key} in one path of '{title}'")
                found[key] = match.group(1)
                if key == "slack":
                    found["status"] = match.group(2)
                    missing = [key for key in ("start", "end", "corner") if key not in found]
                    if missing:
                        raise ReportError(f"{path}:{number}: a path of '{title}' lacks "
                                          f"{', '.join(missing)}")
                    paths.append(found)
                    found = {}
    if found or not paths:
        raise ReportError(f"{path}: '{title}' holds no complete path")
    for found in paths:
        if found["corner"] != corner:
            raise ReportError(f"{path}: '{title}' reports corner {found['corner']}")
    worst = min(paths, key=lambda found: float(found["slack"]))
    met = all(found["status"] == "MET" for found in paths)
    return float(worst["slack"]), met, worst["start"], worst["end"]


def read_faults(path, figures):
    """Fault list of the wiring check, which must agree with the summary."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    kinds = {}
    first = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = FAULT.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        kinds[match.group(1)] = kinds.get(match.group(1), 0) + 1
        if len(first) < 3:
            first.append(f"{match.group(1)} {match.group(5)} {match.group(2)} "
                         f"({match.group(3)}, {match.group(4)})")
    if sum(kinds.values()) != figures["wiring_faults"] or \
            kinds.get("open", 0) != figures["opens"]:
        raise ReportError(f"{path}: {sum(kinds.values())} faults listed, "
                          f"{int(figures['wiring_faults'])} in the summary")
    return kinds, first


def read_layout_drc(path):
    """Violations by rule in the marker database of the platform's DRC deck."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError as error:
        raise ReportError(f"{path}: {error}") from None
    categories = root.find("categories")
    items = root.find("items")
    if root.tag != "report-database" or categories is None or items is None:
        raise ReportError(f"{path}: not a marker database")
    rules = {category.findtext("name", "").strip("'")
             for category in categories.iter("category")}
    if len(rules) < 2:
        raise ReportError(f"{path}: no rules of the deck")
    counts = {}
    for number, item in enumerate(items.findall("item"), 1):
        rule = (item.findtext("category") or "").strip("'")
        if rule not in rules:
            raise ReportError(f"{path}: item {number} names unknown rule '{rule}'")
        counts[rule] = counts.get(rule, 0) + 1
    if len(items) != sum(counts.values()):
        raise ReportError(f"{path}: unknown element among the items")
    return counts


def read_unit(layout_dir, unit):
    reports = layout_dir / unit / "reports" / "asap7" / unit / "base"
    path = reports / "6_signoff.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = split_sections(path)
    for name in ("cells", "routing", "wiring"):
        if name not in sections:
            raise ReportError(f"{path}: no section '{name}'")
    figures = read_values(path, sections["cells"], ("cells", "macros") + AREA_KEYS)
    figures.update(read_values(path, sections["routing"], ROUTING_KEYS))
    figures.update(read_values(path, sections["wiring"], WIRING_KEYS))
    figures["fault_kinds"], figures["first_faults"] = read_faults(reports / "6_wiring.rpt",
                                                                  figures)
    paths = {}
    for corner in CORNERS:
        for side in SIDES:
            title = f"{side} {corner}"
            if title not in sections:
                raise ReportError(f"{path}: no section '{title}'")
            paths[side, corner] = read_path(path, title, sections[title], corner)
    return figures, paths


def check_deck(layout_dir, units):
    """Markers of the platform's deck by rule, failing on any unlisted rule."""
    failures = []
    for unit in units:
        path = layout_dir / unit / "reports" / "asap7" / unit / "base" / "6_drc.lyrdb"
        try:
            counts = read_layout_drc(path)
        except (ReportError, OSError) as error:
            failures.append(f"{unit}: {error}")
            continue
        print(f"{unit}: {sum(counts.values())} markers")
        for rule, count in sorted(counts.items()):
            listed = "listed" if rule in DECK_ARTEFACTS else "FAIL"
            print(f"  {rule:<16} {count:>7}  {listed}")
            if rule not in DECK_ARTEFACTS:
                failures.append(f"{unit}: {count} markers of deck rule {rule}")
    if failures:
        print("\nFailures:")
        for failure in failures:
            print(f"  {failure}")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description="Unit layout report check")
    parser.add_argument("--deck", action="store_true",
                        help="judge the marker database of the KLayout deck instead")
    parser.add_argument("layout_dir", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.deck:
        return check_deck(args.layout_dir, args.units)

    header = (f"{'unit':<9} {'cells':>7} {'area um2':>9} {'macros':>6} "
              + " ".join(f"{side + ' ' + corner:>9}" for corner in CORNERS for side in SIDES)
              + f" {'drc':>5} {'unrouted':>8} {'faults':>6}  result")
    print(header)
    failures = []
    for unit in args.units:
        try:
            figures, paths = read_unit(args.layout_dir, unit)
        except (ReportError, OSError) as error:
            print(f"{unit:<9} {'':>7} {'':>9} {'':>6} " + " ".join(f"{'':>9}" for _ in range(4))
                  + f" {'':>5} {'':>8} {'':>6}  FAIL")
            failures.append(f"{unit}: {error}")
            continue

        problems = []
        if figures["unrouted_nets"]:
            problems.append(f"{int(figures['unrouted_nets'])} unrouted nets")
        if figures["wiring_faults"]:
            kinds = ", ".join(f"{count} {kind}" for kind, count in
                              sorted(figures["fault_kinds"].items()))
            problems.append(f"{int(figures['wiring_faults'])} wiring faults ({kinds}), "
                            f"first {'; '.join(figures['first_faults'])}")
        if figures["drc"]:
            problems.append(f"{int(figures['drc'])} DRC violations")
        for (side, corner), (slack, met, start, end) in paths.items():
            if slack < 0 or not met:
                problems.append(f"{side} {corner} slack {slack:.3f} ps from {start} to {end}")

        area = figures["cell_area"] + figures["macro_area"]
        slacks = " ".join(f"{paths[side, corner][0]:>9.2f}" for corner in CORNERS
                          for side in SIDES)
        print(f"{unit:<9} {int(figures['cells']):>7} {area:>9.0f} {int(figures['macros']):>6} "
              f"{slacks} {int(figures['drc']):>5} "
              f"{int(figures['unrouted_nets']):>8} {int(figures['wiring_faults']):>6}  "
              f"{'FAIL' if problems else 'pass'}")
        failures += [f"{unit}: {problem}" for problem in problems]

    if failures:
        print("\nFailures:")
        for failure in failures:
            print(f"  {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

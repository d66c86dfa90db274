# ============================================================================
# rx_testlist_small.py  Aoudad-RX top-level tests at reduced sizes
# ============================================================================

from testlist import Test

RX_TOP = ("dv/rx_top/tb_aud_rx_top.f",)


def rx_small_test(name, seed, slots, pages, sb_contexts, defrag_contexts, **options):
    """The sizes go to the design as defines and to the test as plusargs."""
    sizes = {"SLOT": slots, "PAGE": pages, "SCTX": sb_contexts, "FCTX": defrag_contexts}
    return Test(name, "tb_aud_rx_top", RX_TOP, ("rx_top.test_rx_small",), seed=seed,
                timeout=600,
                defines=tuple(f"AUD_RX_N_{key}={value}" for key, value in sizes.items()),
                plusargs=tuple(f"+rx_n_{key.lower()}={value}" for key, value in sizes.items()),
                **options)


RX_SMALL_TESTS = [
    rx_small_test("rx_small_s256_p16", 21, 256, 16, 4, 2),
    rx_small_test("rx_small_s512_p32", 43, 512, 32, 4, 2),
    rx_small_test("rx_small_s512_p32_seed41", 41, 512, 32, 4, 2),
    rx_small_test("rx_small_s256_p64", 54, 256, 64, 4, 2),
    rx_small_test("rx_small_s256_p64_seed3", 3, 256, 64, 4, 2),
]

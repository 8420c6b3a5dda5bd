# ============================================================================
# test_ram_tiling.py
# RAM macro choice and tiling against the placed-area rule
# ============================================================================

import math
import pathlib
import sys

import cocotb
from cocotb.triggers import Timer

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

# Macro outlines in um, typed in from the ASAP7 macro LEF files, in the order
# of preference for a tie
MACROS_1RW = [
    ("fakeram7_64x21", 64, 21, 5.510, 11.200),
    ("fakeram7_64x25", 64, 25, 13.110, 6.000),
    ("fakeram7_64x28", 64, 28, 14.630, 6.000),
    ("fakeram7_64x256", 64, 256, 33.250, 46.800),
    ("fakeram7_128x64", 128, 64, 16.720, 21.600),
    ("fakeram7_256x32", 256, 32, 8.360, 42.000),
    ("fakeram7_256x34", 256, 34, 8.930, 42.000),
    ("fakeram7_256x256", 256, 256, 33.250, 84.000),
    ("fakeram7_2048x39", 2048, 39, 20.330, 166.600),
]
MACROS_1R1W = [
    ("fakeregfile_32x46", 32, 46, 6.080, 16.800),
    ("fakeregfile_64x64", 64, 64, 8.360, 28.000),
    ("fakeregfile_128x64", 128, 64, 8.360, 33.600),
]

# Placement halo of 2 um on each side and 400 um^2 per macro for pin access
HALO_UM = 4.0
OVERHEAD_UM2 = 400.0
FLOP_LIMIT_BITS = 4096

# Widths and depths around the macro sizes, both exact multiples and one short
SIZES = [
    (21, 256), (22, 300), (25, 200), (28, 64), (32, 200), (34, 256), (39, 2048),
    (45, 100), (46, 128), (47, 96), (63, 100), (64, 64), (64, 65), (64, 100),
    (64, 128), (64, 129), (65, 64), (100, 200), (127, 300), (128, 256),
    (255, 64), (256, 256), (300, 300), (512, 2048), (64, 4096), (16, 256),
]


def expected_tiling(macros, width, depth):
    """Macro of the smallest placed area, the first on a tie."""
    best = None
    for name, macro_depth, macro_width, size_x, size_y in macros:
        rows = math.ceil(depth / macro_depth)
        cols = math.ceil(width / macro_width)
        area = rows * cols * ((size_x + HALO_UM) * (size_y + HALO_UM) + OVERHEAD_UM2)
        if best is None or area < best[0] - 1e-6:
            best = (area, name, macro_depth, macro_width, rows, cols)
    return best[1:]


@cocotb.test()
async def macro_choice(dut):
    """Every size of the list at both kinds: the flop limit, the macro picked
    and its rows and columns."""
    await Timer(1, unit="ns")
    count = len(SIZES)
    fields = {}
    for name in ("depth_o", "width_o", "rows_o", "cols_o"):
        word = int(getattr(dut, name).value)
        fields[name] = [[(word >> (16 * (kind * count + i))) & 0xFFFF for i in range(count)]
                        for kind in range(2)]
    in_macro = int(dut.in_macro_o.value)
    errors = []
    for kind, macros in enumerate((MACROS_1RW, MACROS_1R1W)):
        for i, (width, depth) in enumerate(SIZES):
            flag = in_macro >> (kind * count + i) & 1
            if flag != int(width * depth > FLOP_LIMIT_BITS):
                errors.append(f"{width}x{depth}: macro flag {flag}")
            if not flag:
                continue
            name, macro_depth, macro_width, rows, cols = expected_tiling(macros, width, depth)
            seen = tuple(fields[field][kind][i] for field in ("depth_o", "width_o", "rows_o",
                                                              "cols_o"))
            if seen != (macro_depth, macro_width, rows, cols):
                errors.append(f"{('1RW', '1R1W')[kind]} {width} bits x {depth} words: macro "
                              f"{seen[0]}x{seen[1]} in {seen[2]}x{seen[3]}, expected {name} "
                              f"in {rows}x{cols}")
    assert not errors, "; ".join(errors)


def test_ram_tiling():
    widths = sum(width << (16 * i) for i, (width, _) in enumerate(SIZES))
    depths = sum(depth << (16 * i) for i, (_, depth) in enumerate(SIZES))
    bits = 16 * len(SIZES)
    runner.run(
        "ivm_ram_tiling_tb",
        "test_ram_tiling",
        ["ivm_pkg.sv", "ivm_ram_pkg.sv", str(HERE / "ivm_ram_tiling_tb.sv")],
        params={"N": len(SIZES), "WIDTHS": f"{bits}'h{widths:x}", "DEPTHS": f"{bits}'h{depths:x}"},
        build_name="ram_tiling",
        arm=None,
    )

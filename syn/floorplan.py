#!/usr/bin/env python3
# ============================================================================
# floorplan.py : DEF floorplan of mbf_top for synthesis
# ============================================================================

import sys

# ----------------------------------------------------------------------------
# Process and macros
# ----------------------------------------------------------------------------
SITE_WIDTH = 0.48
ROW_HEIGHT = 3.78
MARGIN_X = 84 * SITE_WIDTH
MARGIN_Y = 10 * ROW_HEIGHT
HALO = 5.0

MACRO_SIZE = {
    "RM_IHPSG13_1P_512x64_c2_bm_bist":  (784.48, 191.34),
    "RM_IHPSG13_1P_1024x32_c2_bm_bist": (416.64, 336.46),
    "RM_IHPSG13_1P_2048x64_c2_bm_bist": (784.48, 626.70),
    "RM_IHPSG13_2P_256x32_c2_bm_bist":  (702.83, 136.97),
}
RING = "RM_IHPSG13_1P_512x64_c2_bm_bist"
LINE = "RM_IHPSG13_1P_2048x64_c2_bm_bist"
NORMAL = "RM_IHPSG13_1P_1024x32_c2_bm_bist"
FIFO = "RM_IHPSG13_2P_256x32_c2_bm_bist"

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Logic area in mm2 without macros: the unit table of the synthesis notes less
# the macros of each unit, and the register area of the tap delay. It is
# scaled to the cell area of the whole block less its macros (66.16 mm2).
LOGIC_AREA = {
    "cond":  1.44,
    "dbuf":  4.90,
    "delay": 14.33,
    "apod":  5.98,
    "rot":   23.81,
    "sum":   0.61,
    "bfilt": 4.02,
    "comp":  0.16,
    "dma":   0.33,
    "regs":  0.92,
    "seq":   0.06,
    "lctx":  0.32,
    "tap":   0.16,
}
BLOCK_LOGIC_AREA = 66.16
UTILIZATION = 0.65
SCALE = BLOCK_LOGIC_AREA / sum(LOGIC_AREA.values())

GROUP = {
    "cond":  "u_cond.*",
    "dbuf":  "u_dbuf.*",
    "delay": "u_delay.*",
    "apod":  "u_apod.*",
    "rot":   "u_rot.*",
    "sum":   "u_sum.*",
    "bfilt": "u_bfilt.*",
    "comp":  "g_comp.*",
    "dma":   "u_dma.*",
    "regs":  "u_regs.*",
    "seq":   "u_seq.*",
    "lctx":  "u_lctx.*",
    "tap":   "g_tap.*",
}

RINGS = 64
RING_COLUMNS = 2
RING_PITCH = 200.0
LINE_MACROS = 4
COMP_MACROS = 6
FIFO_MACROS = 4
MACRO_PITCH = 800.0

MIDDLE_HEIGHT = RINGS // RING_COLUMNS * RING_PITCH + 200.0
REGS_WIDTH = 2 * MACRO_PITCH + 600.0


def region_area(unit):
    return LOGIC_AREA[unit] * SCALE / UTILIZATION * 1e6


def snap(value, grid):
    return round(value / grid) * grid


# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------
def plan():
    regions = {}
    macros = []

    # Middle band along the data flow, left to right
    bottom = MARGIN_Y
    top = bottom + MIDDLE_HEIGHT
    x = MARGIN_X

    def column(width):
        nonlocal x
        left = x
        x = snap(x + width, SITE_WIDTH)
        return left, x

    left, right = column(region_area("cond") / MIDDLE_HEIGHT)
    regions["cond"] = (left, bottom, right, top)

    left, right = column(RING_COLUMNS * MACRO_PITCH)
    for channel in range(RINGS):
        macro_x = left + (channel // (RINGS // RING_COLUMNS)) * MACRO_PITCH + HALO
        macro_y = bottom + 100.0 + (channel % (RINGS // RING_COLUMNS)) * RING_PITCH
        macros.append((f"u_dbuf.g_channel[{channel}].u_chan.u_ring.g_512x64.u_macro", RING, macro_x, macro_y))
    ring_left = left

    left, right = column(region_area("dbuf") / MIDDLE_HEIGHT)
    regions["dbuf"] = (ring_left, bottom, right, top)

    # The rotation lanes take the weights from below and the delays from above
    lanes = region_area("rot") + region_area("apod")
    left, right = column(lanes / MIDDLE_HEIGHT)
    split = snap(bottom + region_area("apod") / (right - left), ROW_HEIGHT)
    regions["apod"] = (left, bottom, right, split)
    regions["rot"] = (left, split, right, top)

    left, right = column(region_area("sum") / MIDDLE_HEIGHT)
    regions["sum"] = (left, bottom, right, top)

    left, right = column(region_area("bfilt") / MIDDLE_HEIGHT)
    regions["bfilt"] = (left, bottom, right, top)

    # Compounding banks and the output FIFO share the last column
    left, right = column(MACRO_PITCH)
    line_pitch = MACRO_SIZE[LINE][1] + 2 * HALO
    for index in range(COMP_MACROS):
        bank, slot = divmod(index, 3)
        macros.append((f"g_comp.u_comp.g_bank[{bank}].g_macro[{slot}].u_ram.g_2048x64.g_macro[0].u_macro",
                       LINE, left + HALO, bottom + HALO + index * line_pitch))
    comp_top = snap(bottom + COMP_MACROS * line_pitch, ROW_HEIGHT)
    dma_bottom = snap(comp_top + region_area("comp") / (right - left), ROW_HEIGHT)
    fifo_pitch = MACRO_SIZE[FIFO][1] + 2 * HALO
    for slice_index in range(FIFO_MACROS):
        macros.append((f"u_dma.u_fifo.g_256x32.g_slice[{slice_index}].u_macro", FIFO,
                       left + HALO, dma_bottom + HALO + slice_index * fifo_pitch))
    tap_bottom = snap(top - region_area("tap") / (right - left), ROW_HEIGHT)
    regions["comp"] = (left, comp_top, right, dma_bottom)
    regions["dma"] = (left, dma_bottom, right, tap_bottom)
    regions["tap"] = (left, tap_bottom, right, top)
    core_right = x

    # Upper band: tables and control over the rings, delay engine over the rest
    delay_left = MARGIN_X + REGS_WIDTH
    upper = snap(region_area("delay") / (core_right - delay_left), ROW_HEIGHT)
    ceiling = top + upper
    regions["delay"] = (delay_left, top, core_right, ceiling)

    line_top = ceiling - HALO
    for index in range(LINE_MACROS):
        bank, part = divmod(index, 2)
        macros.append((f"u_regs.u_ram.g_line_bank[{bank}].u_line.g_2048x64.g_macro[{part}].u_macro", LINE,
                       MARGIN_X + HALO + part * MACRO_PITCH, line_top - (bank + 1) * (MACRO_SIZE[LINE][1] + 2 * HALO)))
    table_y = line_top - 2 * (MACRO_SIZE[LINE][1] + 2 * HALO) - MACRO_SIZE[NORMAL][1] - HALO
    macros.append(("u_regs.u_ram.u_position.g_512x64.u_macro", RING, MARGIN_X + HALO, table_y))
    macros.append(("u_regs.u_ram.u_normal.g_1024x32.u_macro", NORMAL, MARGIN_X + MACRO_PITCH + HALO, table_y))

    control_left = snap(delay_left - (region_area("seq") + region_area("lctx")) / upper, SITE_WIDTH)
    lctx_bottom = snap(top + region_area("seq") / (delay_left - control_left), ROW_HEIGHT)
    regions["regs"] = (MARGIN_X, top, control_left, ceiling)
    regions["seq"] = (control_left, top, delay_left, lctx_bottom)
    regions["lctx"] = (control_left, lctx_bottom, delay_left, ceiling)

    die = (core_right + MARGIN_X, ceiling + MARGIN_Y)
    return die, regions, macros


# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Sample inputs on the left, APB, trigger, clock and reset on the top over the
# register file, AXI on the right beside the DMA
LEFT_PORTS = [("i_adc_valid", 1, "INPUT"), ("i_adc_data", 896, "INPUT"), ("i_adc_overrange", 64, "INPUT")]
TOP_PORTS = [
    ("i_clk", 1, "INPUT"), ("i_rst_n", 1, "INPUT"), ("i_psel", 1, "INPUT"), ("i_penable", 1, "INPUT"),
    ("i_pwrite", 1, "INPUT"), ("i_paddr", 18, "INPUT"), ("i_pwdata", 32, "INPUT"), ("i_pstrb", 4, "INPUT"),
    ("i_pprot", 3, "INPUT"), ("o_prdata", 32, "OUTPUT"), ("o_pready", 1, "OUTPUT"), ("o_pslverr", 1, "OUTPUT"),
    ("o_irq", 1, "OUTPUT"), ("i_tx_trigger", 1, "INPUT"), ("i_tx_desc", 8, "INPUT"),
]
RIGHT_PORTS = [
    ("o_awid", 4, "OUTPUT"), ("o_awaddr", 32, "OUTPUT"), ("o_awlen", 8, "OUTPUT"), ("o_awsize", 3, "OUTPUT"),
    ("o_awburst", 2, "OUTPUT"), ("o_awlock", 1, "OUTPUT"), ("o_awcache", 4, "OUTPUT"), ("o_awprot", 3, "OUTPUT"),
    ("o_awqos", 4, "OUTPUT"), ("o_awvalid", 1, "OUTPUT"), ("i_awready", 1, "INPUT"), ("o_wdata", 128, "OUTPUT"),
    ("o_wstrb", 16, "OUTPUT"), ("o_wlast", 1, "OUTPUT"), ("o_wvalid", 1, "OUTPUT"), ("i_wready", 1, "INPUT"),
    ("i_bid", 4, "INPUT"), ("i_bresp", 2, "INPUT"), ("i_bvalid", 1, "INPUT"), ("o_bready", 1, "OUTPUT"),
]


def bits(ports):
    for name, width, direction in ports:
        if width == 1:
            yield name, direction
        else:
            for index in range(width):
                yield f"{name}[{index}]", direction


def pins(die, regions):
    placed = []
    left = list(bits(LEFT_PORTS))
    bottom, top = regions["cond"][1], regions["cond"][3]
    for index, (name, direction) in enumerate(left):
        y = snap(bottom + (index + 0.5) * (top - bottom) / len(left), 0.01)
        placed.append((name, direction, "Metal3", 0.0, y, "E"))

    upper = list(bits(TOP_PORTS))
    start, end = regions["regs"][0], regions["lctx"][2]
    for index, (name, direction) in enumerate(upper):
        x = snap(start + (index + 0.5) * (end - start) / len(upper), 0.01)
        placed.append((name, direction, "Metal2", x, die[1], "S"))

    right = list(bits(RIGHT_PORTS))
    bottom, top = regions["dma"][1], regions["dma"][3]
    for index, (name, direction) in enumerate(right):
        y = snap(bottom + (index + 0.5) * (top - bottom) / len(right), 0.01)
        placed.append((name, direction, "Metal3", die[0], y, "W"))
    return placed


# ----------------------------------------------------------------------------
# DEF
# ----------------------------------------------------------------------------
def nm(value):
    return int(round(value * 1000))


def write_def(path):
    die, regions, macros = plan()
    lines = [
        "VERSION 5.8 ;",
        'DIVIDERCHAR "/" ;',
        'BUSBITCHARS "[]" ;',
        "DESIGN mbf_top ;",
        "UNITS DISTANCE MICRONS 1000 ;",
        f"DIEAREA ( 0 0 ) ( {nm(die[0])} {nm(die[1])} ) ;",
    ]

    sites = int(round((die[0] - 2 * MARGIN_X) / SITE_WIDTH))
    rows = int(round((die[1] - 2 * MARGIN_Y) / ROW_HEIGHT))
    for row in range(rows):
        orient = "N" if row % 2 == 0 else "FS"
        lines.append(f"ROW ROW_{row} CoreSite {nm(MARGIN_X)} {nm(MARGIN_Y + row * ROW_HEIGHT)} {orient} "
                     f"DO {sites} BY 1 STEP {nm(SITE_WIDTH)} 0 ;")

    lines.append(f"REGIONS {len(regions)} ;")
    for unit, (x0, y0, x1, y1) in regions.items():
        lines.append(f"- r_{unit} ( {nm(x0)} {nm(y0)} ) ( {nm(x1)} {nm(y1)} ) + TYPE GUIDE ;")
    lines.append("END REGIONS")

    lines.append(f"COMPONENTS {len(macros)} ;")
    for name, master, x, y in macros:
        x = snap(x, SITE_WIDTH)
        y = snap(y, ROW_HEIGHT)
        halo = nm(HALO)
        lines.append(f"- {name} {master} + FIXED ( {nm(x)} {nm(y)} ) N + HALO {halo} {halo} {halo} {halo} ;")
    lines.append("END COMPONENTS")

    placed = pins(die, regions)
    lines.append(f"PINS {len(placed)} ;")
    for name, direction, layer, x, y, orient in placed:
        lines.append(f"- {name} + NET {name} + DIRECTION {direction} + USE SIGNAL")
        lines.append(f"  + PORT + LAYER {layer} ( -150 0 ) ( 150 600 ) + PLACED ( {nm(x)} {nm(y)} ) {orient} ;")
    lines.append("END PINS")

    lines.append(f"GROUPS {len(regions)} ;")
    for unit in regions:
        lines.append(f"- g_{unit} {GROUP[unit]} + REGION r_{unit} ;")
    lines.append("END GROUPS")
    lines.append("END DESIGN")

    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Region table, with the utilization of the room that macros leave
    for unit, (x0, y0, x1, y1) in regions.items():
        area = (x1 - x0) * (y1 - y0)
        for _, master, x, y in macros:
            width, height = MACRO_SIZE[master]
            if x0 <= x < x1 and y0 <= y < y1:
                area -= (width + 2 * HALO) * (height + 2 * HALO)
        use = LOGIC_AREA[unit] * SCALE * 1e6 / area
        print(f"{unit:6s} {x0:9.1f} {y0:9.1f} {x1:9.1f} {y1:9.1f} {area / 1e6:7.2f} mm2 {use:5.2f}", file=sys.stderr)
    print(f"die {die[0]:.2f} x {die[1]:.2f} um, {die[0] * die[1] / 1e6:.1f} mm2", file=sys.stderr)


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: floorplan.py OUTPUT.def")
    write_def(sys.argv[1])

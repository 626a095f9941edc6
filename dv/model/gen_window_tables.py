#!/usr/bin/env python3
"""Router window table generator"""

import argparse
import os
import sys
import time

import bk_model as bm
import bk_regions as br
import gen_region_tables as grt
import gen_tables as gt

NAME_CHARS = 32
STAGES = 3

# Bit positions of a view.hex word: the STATUS, TURN and BEAD registers of the
# router window, then what the testbench needs to drive and check a scenario
VIEW_STATUS = 0
VIEW_TURN = 24
VIEW_BEAD = 40
VIEW_REF_M = 52
VIEW_REF_SMALL_M = 53
VIEW_RETIRE_NOW = 54
VIEW_HARVEST_BOOT = 55
VIEW_RETIRE_BOOT = 56
VIEW_RECORDS = 57
VIEW_STAGE_VALID = 60
VIEW_SEGMENT_TOP = 61
VIEW_SEGMENT_BOTTOM = 62
VIEW_DIGITS = 16

# Fields of the STATUS register
STATUS_ENABLED = 0
STATUS_HARVESTED = 1
STATUS_RETIRED = 2
STATUS_SACRIFICED = 3
STATUS_CONN = 4
STATUS_X = 16
STATUS_Y = 20

# Fields of the TURN register
TURN_MASK = 0
TURN_PERM = 4
TURN_LBDR_LEFT = 8
TURN_LBDR_RIGHT = 12

# Fields of the BEAD register
BEAD_CW = 0
BEAD_CCW = 4
BEAD_CW_STOP_UP = 8
BEAD_CW_STOP_DOWN = 9
BEAD_CCW_STOP_UP = 10
BEAD_CCW_STOP_DOWN = 11

# Fields of the REC and BOX registers
REC_TYPE = 0
REC_POS = 4
REC_EXT_SOUTH = 8
REC_EXT_NORTH = 9
REC_REF_ROW = 12
REC_VALID = 31
BOX_LOW_X = 0
BOX_LOW_Y = 4
BOX_HIGH_X = 8
BOX_HIGH_Y = 12


class Scenario:
    """Boot faults followed by up to two epochs of run-time retirements."""

    def __init__(self, name, mesh, feeds, epochs, expect=None, moves_reference=False, reset_after=False):
        self.name = name
        self.mesh = mesh
        self.feeds = dict(feeds)
        self.epochs = [frozenset(epoch) for epoch in epochs]
        self.expect = expect or {}
        self.moves_reference = moves_reference
        self.reset_after = reset_after
        self.stages = []

        # Form at boot, then grow the disabled set at each epoch
        formation = br.form(mesh, self.feeds)
        self.stages.append(formation)
        for epoch in self.epochs:
            formation = br.retire(formation, epoch)
            self.stages.append(formation)
        self.maps = [br.RegionMap(formation) for formation in self.stages]

    def retired_by(self, stage):
        found = set()
        for epoch in self.epochs[:stage]:
            found |= epoch
        return found

    def sacrificed_by(self, stage):
        found = set()
        for formation in self.stages[:stage + 1]:
            found |= formation.sacrificed
        return found

    def references(self, stage):
        """Every M and every m of the regions of one stage."""
        region_map = self.maps[stage]
        big, small = set(), set()
        for region in region_map.regions:
            ref_m, ref_small_m = region_map.reference_nodes(region)
            if ref_m is not None:
                big.add(ref_m)
            if ref_small_m is not None:
                small.add(ref_small_m)
        return big, small

    def describe(self, stage):
        mesh = self.mesh
        formation = self.stages[stage]
        big, small = self.references(stage)
        retired = " ".join(mesh.name(node) for node in sorted(self.epochs[stage - 1])) if stage else "-"
        return (f"{self.name} stage {stage}: retired {retired}, {len(formation.enabled)} enabled, "
                f"regions {', '.join(str(r) for r in formation.regions) or 'none'}, "
                f"M {' '.join(mesh.name(n) for n in sorted(big)) or '-'}, "
                f"m {' '.join(mesh.name(n) for n in sorted(small)) or '-'}")

    def print_map(self, stage):
        mesh = self.mesh
        formation = self.stages[stage]
        retired = self.retired_by(stage)
        sacrificed = self.sacrificed_by(stage)
        for y in range(mesh.rows - 1, -1, -1):
            cells = []
            for x in range(mesh.cols):
                node = mesh.index(x, y)
                if node in retired:
                    cells.append("R")
                elif node in self.feeds:
                    cells.append("X")
                elif node in sacrificed:
                    cells.append("s")
                elif node in formation.disabled:
                    cells.append("x")
                else:
                    cells.append(".")
            print(f"    {y:2d} " + " ".join(cells))

    def view_word(self, stage, node):
        mesh = self.mesh
        formation = self.stages[stage]
        region_map = self.maps[stage]
        feed = self.feeds.get(node, 0)
        word = 1 << VIEW_STAGE_VALID
        word |= bool(feed & grt.FEED_HARVEST) << VIEW_HARVEST_BOOT
        word |= bool(feed & grt.FEED_RETIRE) << VIEW_RETIRE_BOOT
        if stage:
            word |= (node in self.epochs[stage - 1]) << VIEW_RETIRE_NOW

        # Status
        x, y = mesh.coord(node)
        enabled = node in formation.enabled
        retired = bool(feed & grt.FEED_RETIRE) or node in self.retired_by(stage)
        status = enabled << STATUS_ENABLED
        status |= bool(feed & grt.FEED_HARVEST) << STATUS_HARVESTED
        status |= retired << STATUS_RETIRED
        status |= (node in self.sacrificed_by(stage)) << STATUS_SACRIFICED
        status |= x << STATUS_X
        status |= y << STATUS_Y
        if not enabled:
            return word | status << VIEW_STATUS

        # Connectivity, masks, permissions and the bits received from each connected neighbor
        # at the initial beads
        state = region_map.initial_beads()
        node_bits, _ = gt.region_node_words(region_map, state, node)
        conn, perm, left, right = gt.node_fields(node_bits)
        status |= conn << STATUS_CONN
        word |= status << VIEW_STATUS
        turn = region_map.mask_bits(node) << TURN_MASK
        turn |= perm << TURN_PERM
        turn |= (left & conn) << TURN_LBDR_LEFT
        turn |= (right & conn) << TURN_LBDR_RIGHT
        word |= turn << VIEW_TURN
        bead = state.cw[node] << BEAD_CW
        bead |= state.ccw[node] << BEAD_CCW
        bead |= self.limit_bits(stage, node)
        word |= bead << VIEW_BEAD

        big, small = self.references(stage)
        word |= (node in big) << VIEW_REF_M
        word |= (node in small) << VIEW_REF_SMALL_M
        word |= len(region_map.records.get(node, [])) << VIEW_RECORDS
        for segment in bm.segments(mesh, formation.enabled):
            if segment.col == x and segment.low <= y <= segment.high:
                word |= (y == segment.high) << VIEW_SEGMENT_TOP
                word |= (y == segment.low) << VIEW_SEGMENT_BOTTOM
        return word

    def limit_bits(self, stage, node):
        """Stop bits of the BEAD register from the region model's bead stops."""
        cw_up, cw_down, ccw_up, ccw_down = self.maps[stage].bead_stops()[node]
        bits = cw_up << BEAD_CW_STOP_UP
        bits |= cw_down << BEAD_CW_STOP_DOWN
        bits |= ccw_up << BEAD_CCW_STOP_UP
        bits |= ccw_down << BEAD_CCW_STOP_DOWN
        return bits

    def record_words(self, stage, node):
        """REC and BOX register values of each record of a node."""
        found = self.maps[stage].records.get(node, []) if node in self.stages[stage].enabled else []
        words = []
        for record in found:
            region = record.region
            rec = 1 << REC_VALID
            rec |= region.rtype << REC_TYPE
            rec |= record.pos << REC_POS
            rec |= record.ext_south << REC_EXT_SOUTH
            rec |= record.ext_north << REC_EXT_NORTH
            if record.ref_row is not None:
                rec |= record.ref_row << REC_REF_ROW
            box = region.x_lo << BOX_LOW_X
            box |= region.y_lo << BOX_LOW_Y
            box |= region.x_hi << BOX_HIGH_X
            box |= region.y_hi << BOX_HIGH_Y
            words += [rec, box]
        return words


def scenarios(mesh):
    """Named retirement scenarios of one mesh size, some with disabled sets worked by hand."""
    at = mesh.index
    cols, rows = mesh.cols, mesh.rows
    found = []

    def add(name, feeds, epochs, expect=None, moves_reference=False, reset_after=False):
        found.append(Scenario(name, mesh, feeds, [{at(*tile) for tile in epoch} for epoch in epochs],
                              expect, moves_reference, reset_after))

    # One interior tile of a fault-free mesh
    middle = (cols // 2, rows // 2)
    add("retire-one", {}, [[middle]], {1: {at(*middle)}}, reset_after=True)

    # Three tiles far apart in one epoch, then a fourth in a second epoch
    if cols >= 8 and rows >= 6:
        first = [(1, 1), (cols - 3, rows - 2), (cols // 2, 2)]
        add("retire-several", {}, [first], {1: {at(*tile) for tile in first}})
        add("retire-two-epochs", {}, [[(2, rows - 3)], [(cols - 2, 2)]],
            {1: {at(2, rows - 3)}, 2: {at(2, rows - 3), at(cols - 2, 2)}})

    # An FB-5 whose south extension ends at M in row 0, then a retirement under
    # that extension, so M moves up onto the new region's ring
    if cols >= 5 and rows >= 5:
        region = (cols // 2, rows - 2)
        below = (cols // 2 - 1, 1)
        add("retire-reference", {at(*region): grt.FEED_HARVEST}, [[below]], moves_reference=True)

    # Design review finding 8: the partition decision of boot stands after a retirement
    if (cols, rows) == (12, 8):
        fuses = {at(5, y): grt.FEED_HARVEST for y in (0, 2, 4, 6, 7)}
        add("finding8", fuses, [[(6, 3)]],
            {0: grt.columns(mesh, 0, 5), 1: grt.columns(mesh, 0, 6)})

        # Finding 9: a harvested tile that never ends its packet, while another retires
        add("finding9", {at(7, 4): grt.FEED_HARVEST}, [[(3, 2)]], {0: {at(7, 4)}, 1: {at(7, 4), at(3, 2)}})

        # Finding 10: a tile retired at run time, then reset with its request held
        add("finding10", {}, [[(4, 4)]], {1: {at(4, 4)}}, reset_after=True)

        # The retirement under load
        add("retire-load", {}, [[(8, 5)]], {1: {at(8, 5)}})
    return found


def name_word(name):
    return name.encode("ascii")[:NAME_CHARS].rjust(NAME_CHARS, b"\0").hex()


def check(scenario):
    """Problems with a scenario's hand-worked sets or its intent, as text."""
    mesh = scenario.mesh
    problems = []
    for stage, disabled in scenario.expect.items():
        got = scenario.stages[stage].disabled
        if got != frozenset(disabled):
            problems.append(f"{scenario.name} stage {stage} disables "
                            f"{sorted(mesh.name(n) for n in got)}, worked by hand "
                            f"{sorted(mesh.name(n) for n in disabled)}")
    for stage in range(1, len(scenario.stages)):
        lost = scenario.stages[stage - 1].disabled - scenario.stages[stage].disabled
        if lost:
            problems.append(f"{scenario.name} stage {stage} enables {sorted(mesh.name(n) for n in lost)} again")
    if scenario.moves_reference and scenario.references(0) == scenario.references(1):
        problems.append(f"{scenario.name}: the retirement moves neither M nor m")

    # A reset with the requests held forms the faults afresh, and the test expects the last stage
    if scenario.reset_after and br.fresh(scenario.stages[-1]).disabled != scenario.stages[-1].disabled:
        problems.append(f"{scenario.name}: a fresh formation after reset differs from the last epoch")
    return problems


def write_tables(cols, rows, out_dir):
    mesh = bm.Mesh(cols, rows)
    started = time.monotonic()
    slots = gt.region_records()
    print(f"gen_window_tables: {cols}x{rows} mesh")

    # Form every stage of every scenario and check it
    found = scenarios(mesh)
    for scenario in found:
        for stage in range(len(scenario.stages)):
            print(f"gen_window_tables: {scenario.describe(stage)}")
            scenario.print_map(stage)
            most = max((len(records) for records in scenario.maps[stage].records.values()), default=0)
            if most > slots:
                print(f"gen_window_tables: {scenario.name} stage {stage} needs {most} records at one node",
                      file=sys.stderr)
                return 1
        problems = check(scenario)
        for problem in problems:
            print(f"gen_window_tables: {problem}", file=sys.stderr)
        if problems:
            return 1

    # Write one view word and the records of every scenario, stage and node
    view_lines = []
    record_lines = []
    for scenario in found:
        for stage in range(STAGES):
            for node in mesh.nodes():
                if stage >= len(scenario.stages):
                    view_lines.append(f"{0:0{VIEW_DIGITS}x}\n")
                    record_lines.extend(f"{0:08x}\n" for _ in range(2 * slots))
                    continue
                view_lines.append(f"{scenario.view_word(stage, node):0{VIEW_DIGITS}x}\n")
                words = scenario.record_words(stage, node)
                words += [0] * (2 * slots - len(words))
                record_lines.extend(f"{word:08x}\n" for word in words)
    files = {
        "summary.hex": [f"{value:08x}\n" for value in (len(found), cols, rows, slots, STAGES)],
        "names.hex": [name_word(scenario.name) + "\n" for scenario in found],
        "view.hex": view_lines,
        "records.hex": record_lines,
    }
    os.makedirs(out_dir, exist_ok=True)
    for file_name, lines in files.items():
        with open(os.path.join(out_dir, file_name), "w", encoding="ascii") as handle:
            handle.writelines(lines)
    with open(os.path.join(out_dir, "windows.txt"), "w", encoding="ascii") as handle:
        handle.write(
            f"Expected router state of {len(found)} retirement scenarios on a {cols}x{rows} mesh,\n"
            f"after boot (stage 0) and after each epoch (stages 1 and 2), beads at their initial\n"
            f"positions.\n"
            f"summary.hex: scenario count, COLS, ROWS, records per node, stages per scenario.\n"
            f"names.hex: one {NAME_CHARS}-character ASCII name per scenario, right-aligned.\n"
            f"view.hex: one {VIEW_DIGITS}-digit word per scenario, stage and node, line\n"
            f"  (scenario*{STAGES} + stage)*TILES + node: the router window's STATUS in 23:0,\n"
            f"  TURN in 39:24 and BEAD in 51:40, then M 52, m 53, retire requested for this\n"
            f"  stage's epoch 54, harvest_i at boot 55, retire_req_i at boot 56, record count\n"
            f"  59:57, stage present 60, top of its column segment 61, bottom 62. A disabled\n"
            f"  node holds its STATUS fields only. LBDR bits\n"
            f"  toward a missing or disabled neighbor are 0, and the stop bits mark the node that\n"
            f"  holds a limit only.\n"
            f"records.hex: {slots} pairs of REC and BOX register values per scenario, stage and\n"
            f"  node, in any slot order, zero when unused.\n"
            f"Generated by dv/model/gen_window_tables.py --cols {cols} --rows {rows}.\n"
        )
        for scenario in found:
            for stage in range(len(scenario.stages)):
                handle.write(scenario.describe(stage) + "\n")
    print(f"gen_window_tables: wrote {len(found)} scenarios to {out_dir} in {time.monotonic() - started:.1f} s")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the expected router windows of retirement scenarios.")
    parser.add_argument("--cols", type=int, required=True)
    parser.add_argument("--rows", type=int, required=True)
    parser.add_argument("--out", required=True, help="output directory")
    args = parser.parse_args(argv)
    try:
        return write_tables(args.cols, args.rows, args.out)
    except ValueError as error:
        print(f"gen_window_tables: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())

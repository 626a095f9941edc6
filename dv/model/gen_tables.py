#!/usr/bin/env python3
"""Model table generator"""

import argparse
import os
import re
import sys
import time

import bk_model
import bk_regions
import gen_region_tables


# Bit positions of a route.hex word. The low bits are laid out as route_t.
ROUTE_NEED_RIGHT = 0
ROUTE_NEED_LEFT = 4
ROUTE_FORCED = 8
ROUTE_CAND = 13
ROUTE_OWN = 18
ROUTE_OWN_TURN = 23
ROUTE_DIGITS = 9

# Bit positions of a node.hex word
NODE_CONN = 0
NODE_PERM = 4
NODE_LEFT = 8
NODE_RIGHT = 12
NODE_DIGITS = 4

# Bit positions of a masks.hex word
MASK_TURNS = 0
MASK_ENABLED = 4
MASK_DEAD_LEFT = 8
MASK_DEAD_RIGHT = 12
MASK_DIGITS = 4

# Width of the pattern label in region.hex
LABEL_CHARS = 32
REGION_DIGITS = 2 * LABEL_CHARS

PACKAGE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "bk_pkg.sv")

# LBDR bit behind each side of each direction, as bk_turn_ctl exports them
SIDE_BITS = {
    bk_model.NORTH: ("Rnw", "Rne"),
    bk_model.EAST: ("Ren", "Res"),
    bk_model.SOUTH: ("Rse", "Rsw"),
    bk_model.WEST: ("Rwn", "Rws"),
}


def route_word(found):
    """route.hex word of one entry from its candidates."""
    word = 0
    for candidate in found:
        port = candidate.port
        word |= 1 << (ROUTE_CAND + port)
        if candidate.side == "left":
            word |= 1 << (ROUTE_NEED_LEFT + port)
        elif candidate.side == "right":
            word |= 1 << (ROUTE_NEED_RIGHT + port)
        if candidate.own is not None:
            word |= 1 << (ROUTE_OWN + port)
            word |= candidate.own[1] << (ROUTE_OWN_TURN + 2 * port)
    return word


def node_word(node, state):
    """node.hex word: connectivity, own permissions and neighbor bits."""
    word = 0
    for port, connected in zip(bk_model.DIRECTIONS, bk_model.connectivity(state.mesh, node, state.enabled)):
        word |= connected << (NODE_CONN + port)
    for turn in range(len(bk_model.TURN_NAMES)):
        word |= state.perm(node, turn) << (NODE_PERM + turn)
    bits = bk_model.routing_bits(node, state)
    for port, (left, right) in SIDE_BITS.items():
        word |= bits[left] << (NODE_LEFT + port)
        word |= bits[right] << (NODE_RIGHT + port)
    return word


def legal_of_words(route, perm, left, right):
    """Legal mask of a route.hex word under given permission and neighbor bits."""
    mask = 0
    for port in bk_model.PORTS:
        if not route >> (ROUTE_CAND + port) & 1:
            continue
        if route >> (ROUTE_FORCED + port) & 1:
            mask |= 1 << port
            continue
        if route >> (ROUTE_OWN + port) & 1:
            turn = route >> (ROUTE_OWN_TURN + 2 * port) & 3
            if not perm >> turn & 1:
                continue
        if port != bk_model.LOCAL:
            if route >> (ROUTE_NEED_LEFT + port) & 1 and not left >> port & 1:
                continue
            if route >> (ROUTE_NEED_RIGHT + port) & 1 and not right >> port & 1:
                continue
        mask |= 1 << port
    return mask


def node_fields(word):
    """(conn, perm, left, right) of a node.hex word."""
    return tuple(word >> low & 0xF for low in (NODE_CONN, NODE_PERM, NODE_LEFT, NODE_RIGHT))



def write_tables(cols, rows, out_dir):
    mesh = bk_model.Mesh(cols, rows)
    state = bk_model.BeadState.initial(mesh)
    started = time.monotonic()

    # Compute the legal masks at the initial beads
    print(f"gen_tables: {cols}x{rows} mesh, initial beads")
    masks = bk_model.legal_table(state)

    # Refuse to write a table that the checks reject
    route = bk_model.route_fn_from_table(mesh, masks)
    for name, check in (
        ("deadlock freedom", lambda: bk_model.check_deadlock_free(mesh, None, route)),
        ("reachability", lambda: bk_model.check_reachable(mesh, None, route, max_hops=cols + rows - 2)),
    ):
        ok, witness = check()
        print(f"gen_tables: {name}: {'ok' if ok else 'FAILED'}")
        if not ok:
            print(f"gen_tables: {witness}", file=sys.stderr)
            return 1

    # Encode the candidates, and refuse words that disagree with the masks
    table = bk_model.static_table(mesh, state.enabled)
    routes = [route_word(found) for found in table]
    nodes = [node_word(node, state) for node in mesh.nodes()]
    for index, (route, mask) in enumerate(zip(routes, masks)):
        node = index // (5 * mesh.tiles)
        _, perm, left, right = node_fields(nodes[node])
        if legal_of_words(route, perm, left, right) != mask:
            print(f"gen_tables: route word of entry {index} disagrees with its legal mask", file=sys.stderr)
            return 1

    # Write the table and its description
    os.makedirs(out_dir, exist_ok=True)
    hex_path = os.path.join(out_dir, "legal.hex")
    with open(hex_path, "w", encoding="ascii") as hex_file:
        hex_file.writelines(f"{mask:02x}\n" for mask in masks)
    txt_path = os.path.join(out_dir, "legal.txt")
    with open(txt_path, "w", encoding="ascii") as txt_file:
        txt_file.write(
            f"Legal output sets of a {cols}x{rows} Bukavu-NoC mesh without faults, beads at their\n"
            f"initial positions. legal.hex holds {mesh.tiles * 5 * mesh.tiles} lines, one two-digit hex\n"
            f"mask per entry, bit p set when output port p (N=0 E=1 S=2 W=3 L=4) is legal.\n"
            f"Entry index = (node*5 + in_port)*{mesh.tiles} + dst, node = y*{cols} + x.\n"
            f"Load with $readmemh into logic [4:0] legal [{mesh.tiles * 5 * mesh.tiles}].\n"
            f"Generated by dv/model/gen_tables.py --cols {cols} --rows {rows}.\n"
        )

    # Write the candidate and node tables for the unit testbench
    for name, words, digits in (("route.hex", routes, ROUTE_DIGITS), ("node.hex", nodes, NODE_DIGITS)):
        with open(os.path.join(out_dir, name), "w", encoding="ascii") as hex_file:
            hex_file.writelines(f"{word:0{digits}x}\n" for word in words)
    with open(os.path.join(out_dir, "route.txt"), "w", encoding="ascii") as txt_file:
        txt_file.write(
            f"Static routes of a {cols}x{rows} Bukavu-NoC mesh without faults, in legal.hex order.\n"
            f"route.hex holds one {ROUTE_DIGITS}-digit hex word per entry. Bits 17:0 are the route_t\n"
            f"that bk_route computes (need_right 3:0, need_left 7:4, forced 12:8, cand 17:13).\n"
            f"Bit 18+p is set when candidate p makes a restricted turn at the node, and\n"
            f"bits 24+2p:23+2p hold that turn (ES=0 SW=1 EN=2 NW=3).\n"
            f"node.hex holds one {NODE_DIGITS}-digit hex word per node: conn 3:0, perm_i 7:4 and\n"
            f"nbr_left_i 11:8, nbr_right_i 15:12 at the initial beads, indexed by port_e.\n"
            f"Generated by dv/model/gen_tables.py --cols {cols} --rows {rows}.\n"
        )
    print(f"gen_tables: wrote {hex_path} ({len(masks)} entries), route.hex and node.hex "
          f"in {time.monotonic() - started:.1f} s")
    return 0


# Turn behind each restricted LBDR bit
SIDE_TURNS = {
    "Rnw": bk_model.TURN_NW,
    "Ren": bk_model.TURN_EN,
    "Res": bk_model.TURN_ES,
    "Rsw": bk_model.TURN_SW,
}


def region_records():
    """REGION_RECORDS as bk_pkg sets it."""
    with open(PACKAGE, encoding="utf-8") as handle:
        found = re.search(r"REGION_RECORDS\s*=\s*(\d+)", handle.read())
    if found is None:
        raise ValueError(f"no REGION_RECORDS in {PACKAGE}")
    return int(found.group(1))


def parse_faults(mesh, text):
    """Tiles of a fault list written x,y;x,y..."""
    faults = set()
    for item in text.split(";"):
        if not item.strip():
            continue
        try:
            x, y = (int(value) for value in item.split(","))
        except ValueError:
            raise ValueError(f"cannot read fault '{item}', write x,y;x,y...") from None
        if not (0 <= x < mesh.cols and 0 <= y < mesh.rows):
            raise ValueError(f"fault ({x},{y}) outside the {mesh.cols}x{mesh.rows} mesh")
        faults.add(mesh.index(x, y))
    if not faults:
        raise ValueError("empty fault list")
    return faults


def find_pattern(mesh, faults=None, name=None):
    """Boot pattern of a fault list, or of a name that the region tables use."""
    if faults is not None:
        feeds = {node: gen_region_tables.FEED_HARVEST for node in parse_faults(mesh, faults)}
        return gen_region_tables.Pattern(faults.replace(" ", ""), mesh, feeds)
    return gen_region_tables.Pattern(name, mesh, gen_region_tables.pattern_feeds(mesh, name))


def region_route_word(region_map, node, in_port, dst):
    """route.hex word of one entry of the region model's static entry."""
    if node not in region_map.enabled or dst not in region_map.enabled:
        return 0
    exclusive, forced, kept = region_map.static_entry(node, in_port, dst)
    word = route_word(kept)
    travel = bk_model.opposite(in_port) if in_port != bk_model.LOCAL else None
    for port in exclusive if exclusive is not None else forced:
        word |= 1 << (ROUTE_CAND + port)
        word |= 1 << (ROUTE_FORCED + port)
        turn = bk_model.RESTRICTED_TURNS.get((travel, port))
        if turn is not None:
            word |= 1 << (ROUTE_OWN + port)
            word |= turn << (ROUTE_OWN_TURN + 2 * port)
    return word


def region_node_words(region_map, state, node):
    """(node.hex word, masks.hex word) of a node under its turn masks."""
    mesh = region_map.mesh
    if node not in region_map.enabled:
        return 0, 0
    word = 0
    for port, connected in zip(bk_model.DIRECTIONS, bk_model.connectivity(mesh, node, region_map.enabled)):
        word |= connected << (NODE_CONN + port)
    for turn in range(len(bk_model.TURN_NAMES)):
        permitted = state.perm(node, turn) and not region_map.masked(node, turn)
        word |= permitted << (NODE_PERM + turn)
    status = region_map.mask_bits(node) << MASK_TURNS | 1 << MASK_ENABLED

    # Export a restricted turn only when the neighbor permits it and can take it
    for port, sides in SIDE_BITS.items():
        for name, node_low, dead_low in zip(sides, (NODE_LEFT, NODE_RIGHT), (MASK_DEAD_LEFT, MASK_DEAD_RIGHT)):
            if name not in SIDE_TURNS:
                word |= 1 << (node_low + port)
                continue
            turn = SIDE_TURNS[name]
            neighbor = mesh.neighbor(node, port)
            dead = (
                neighbor is None
                or neighbor not in region_map.enabled
                or region_map.masked(neighbor, turn)
                or not region_map._turn_possible(neighbor, turn)
            )
            if dead:
                status |= 1 << (dead_low + port)
            elif state.exported(neighbor, turn):
                word |= 1 << (node_low + port)
    return word, status


def write_region_tables(cols, rows, out_dir, faults=None, name=None, pattern=None, command=None):
    mesh = bk_model.Mesh(cols, rows)
    started = time.monotonic()
    slots = region_records()
    if pattern is None:
        pattern = find_pattern(mesh, faults, name)
    region_map = pattern.region_map
    enabled = region_map.enabled
    state = region_map.initial_beads()
    print(f"gen_tables: {cols}x{rows} mesh, {pattern.describe()}")
    print(f"gen_tables: {len(enabled)} enabled, {len(region_map.masks)} nodes with turn masks")

    # Note a boot formation that differs from the one of the routing specification
    specified = bk_regions.form(mesh, pattern.formation.faulty, pattern.formation.previous).disabled
    if specified != pattern.formation.disabled:
        print(f"gen_tables: note, the enabled-tile partition rule disables "
              f"{sorted(mesh.name(node) for node in specified)} instead")

    # Refuse a pattern that needs more records than a node holds
    most = max((len(found) for found in region_map.records.values()), default=0)
    if most > slots:
        print(f"gen_tables: a node needs {most} records, REGION_RECORDS is {slots}", file=sys.stderr)
        return 1

    # Compute the legal masks at the initial beads and check them
    masks = region_map.legal_table(state)
    route = bk_model.route_fn_from_table(mesh, masks)
    for check_name, check in (
        ("deadlock freedom", lambda: bk_model.check_deadlock_free(mesh, enabled, route)),
        ("reachability", lambda: bk_model.check_reachable(mesh, enabled, route)),
    ):
        ok, witness = check()
        print(f"gen_tables: {check_name}: {'ok' if ok else 'FAILED'}")
        if not ok:
            print(f"gen_tables: {witness}", file=sys.stderr)
            return 1

    # Encode the static entries, and refuse words that disagree with the masks
    routes = [
        region_route_word(region_map, node, in_port, dst)
        for node in mesh.nodes()
        for in_port in bk_model.PORTS
        for dst in mesh.nodes()
    ]
    words = [region_node_words(region_map, state, node) for node in mesh.nodes()]
    nodes = [word for word, _ in words]
    statuses = [status for _, status in words]
    for index, (route_bits, mask) in enumerate(zip(routes, masks)):
        _, perm, left, right = node_fields(nodes[index // (5 * mesh.tiles)])
        if legal_of_words(route_bits, perm, left, right) != mask:
            print(f"gen_tables: route word of entry {index} disagrees with its legal mask", file=sys.stderr)
            return 1
    records = []
    for node in mesh.nodes():
        found = [gen_region_tables.record_word(record) for record in region_map.records.get(node, [])]
        records += found + [0] * (slots - len(found))

    # Write the tables
    os.makedirs(out_dir, exist_ok=True)
    label = pattern.name.encode("ascii")[:LABEL_CHARS].rjust(LABEL_CHARS, b"\0")
    files = (
        ("legal.hex", masks, 2),
        ("route.hex", routes, ROUTE_DIGITS),
        ("node.hex", nodes, NODE_DIGITS),
        ("records.hex", records, gen_region_tables.RECORD_DIGITS),
        ("masks.hex", statuses, MASK_DIGITS),
        ("region.hex", [cols, rows, slots, int.from_bytes(label, "big")], REGION_DIGITS),
    )
    for file_name, values, digits in files:
        with open(os.path.join(out_dir, file_name), "w", encoding="ascii") as handle:
            handle.writelines(f"{value:0{digits}x}\n" for value in values)
    if command is None:
        option = f"--faults '{faults}'" if faults is not None else f"--pattern {name}"
        command = f"dv/model/gen_tables.py --cols {cols} --rows {rows} {option}"
    with open(os.path.join(out_dir, "legal.txt"), "w", encoding="ascii") as txt_file:
        txt_file.write(
            f"Legal output sets of a {cols}x{rows} Bukavu-NoC mesh with fault regions, beads at their\n"
            f"initial positions. {pattern.describe()}\n"
            f"legal.hex holds {mesh.tiles * 5 * mesh.tiles} lines, one two-digit hex mask per entry,\n"
            f"bit p set when output port p (N=0 E=1 S=2 W=3 L=4) is legal, zero where the node or\n"
            f"the destination is disabled. Entry index = (node*5 + in_port)*{mesh.tiles} + dst,\n"
            f"node = y*{cols} + x.\n"
            f"Generated by {command}.\n"
        )
    with open(os.path.join(out_dir, "route.txt"), "w", encoding="ascii") as txt_file:
        txt_file.write(
            f"Static routes of a {cols}x{rows} Bukavu-NoC mesh with fault regions, in legal.hex order.\n"
            f"{pattern.describe()}\n"
            f"route.hex holds one {ROUTE_DIGITS}-digit hex word per entry. Bits 17:0 are the route_t of the\n"
            f"region model (need_right 3:0, need_left 7:4, forced 12:8, cand 17:13), with forced set on\n"
            f"every port that is legal whatever the beads say. Bit 18+p is set when candidate p makes\n"
            f"a restricted turn at the node, and bits 24+2p:23+2p hold that turn (ES=0 SW=1 EN=2 NW=3).\n"
            f"node.hex holds one {NODE_DIGITS}-digit hex word per node: conn 3:0, perm_i 7:4 and\n"
            f"nbr_left_i 11:8, nbr_right_i 15:12 at the initial beads under the turn masks.\n"
            f"records.hex holds {slots} region_rec_t words per node, line node*{slots} + slot, zero when\n"
            f"unused: ref_row 3:0, ext_north 4, ext_south 5, pos 9:6, high 17:10, low 25:18 (coord_t,\n"
            f"y above x), rtype 29:26, valid 30.\n"
            f"masks.hex holds one {MASK_DIGITS}-digit word per node: mask_i 3:0, enabled 4, and 11:8 and\n"
            f"15:12 the nbr_left_i and nbr_right_i bits that stay low at every bead position.\n"
            f"region.hex holds COLS, ROWS, REGION_RECORDS and the {LABEL_CHARS}-character pattern label.\n"
            f"Generated by {command}.\n"
        )
    print(f"gen_tables: wrote {len(masks)} entries of pattern {pattern.name} to {out_dir} "
          f"in {time.monotonic() - started:.1f} s")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the model tables for $readmemh.")
    parser.add_argument("--cols", type=int, required=True)
    parser.add_argument("--rows", type=int, required=True)
    parser.add_argument("--out", required=True, help="output directory")
    group = parser.add_mutually_exclusive_group()
    group.add_argument("--faults", help="faulty tiles, x,y;x,y...")
    group.add_argument("--pattern", help="a pattern name of gen_region_tables.py, such as harvest-0")
    args = parser.parse_args(argv)
    try:
        if args.faults is not None or args.pattern is not None:
            return write_region_tables(args.cols, args.rows, args.out, args.faults, args.pattern)
        return write_tables(args.cols, args.rows, args.out)
    except ValueError as error:
        print(f"gen_tables: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())

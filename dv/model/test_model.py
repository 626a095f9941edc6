"""Reference model tests"""

import itertools
import multiprocessing
import os
import random
import subprocess
import sys
import time
import zlib
from concurrent.futures import ProcessPoolExecutor

import pytest

import bk_model as m
import gen_tables
from bk_model import EAST, LOCAL, NORTH, SOUTH, WEST, TURN_EN, TURN_ES, TURN_NW, TURN_SW

HERE = os.path.dirname(os.path.abspath(__file__))

SQUARE_SIZES = [(cols, rows) for cols in range(2, 7) for rows in range(2, 7)]


def seeded(request):
    seed = zlib.crc32(request.node.name.encode())
    print(f"{request.node.name}: seed {seed}")
    return random.Random(seed)


def check_both(mesh, state, max_hops=None):
    route = m.make_route_fn(state)
    dead_ok, dead_witness = m.check_deadlock_free(mesh, state.enabled, route)
    assert dead_ok, str(dead_witness)
    reach_ok, reach_witness = m.check_reachable(mesh, state.enabled, route, max_hops=max_hops)
    assert reach_ok, str(reach_witness)


def node(mesh, x, y):
    return mesh.index(x, y)


# ---------------------------------------------------------------------------
# Header and geometry
# ---------------------------------------------------------------------------


def test_header_by_hand():
    head = m.Header(dst_x=3, dst_y=2, src_x=1, src_y=0, cls=5, length=16, reserved=0x55)
    assert head.pack() == 0xAB050123
    assert m.Header.unpack(0xAB050123) == head
    assert m.Header.unpack(0x0000_00F0) == m.Header(dst_x=0, dst_y=15, length=0)


def test_header_round_trip(request):
    rng = seeded(request)
    for _ in range(2000):
        word = rng.getrandbits(32)
        assert m.Header.unpack(word).pack() == word
    with pytest.raises(ValueError):
        m.Header(dst_x=16, dst_y=0).pack()
    with pytest.raises(ValueError):
        m.Header(dst_x=0, dst_y=0, length=32).pack()
    with pytest.raises(ValueError):
        m.Header.unpack(1 << 32)


def test_geometry():
    mesh = m.Mesh(4, 3)
    assert mesh.tiles == 12
    assert mesh.index(3, 2) == 11 and mesh.coord(6) == (2, 1)
    assert mesh.neighbor(5, NORTH) == 9
    assert mesh.neighbor(5, EAST) == 6
    assert mesh.neighbor(5, SOUTH) == 1
    assert mesh.neighbor(5, WEST) == 4
    assert mesh.neighbor(5, LOCAL) is None
    assert mesh.neighbor(0, SOUTH) is None and mesh.neighbor(0, WEST) is None
    assert mesh.neighbor(11, NORTH) is None and mesh.neighbor(11, EAST) is None
    assert [m.opposite(port) for port in m.PORTS] == [SOUTH, WEST, NORTH, EAST, LOCAL]
    with pytest.raises(ValueError):
        m.Mesh(1, 4)
    with pytest.raises(ValueError):
        m.Mesh(17, 4)


# ---------------------------------------------------------------------------
# Beads, LBDR bits and legal sets, expected values worked by hand
# ---------------------------------------------------------------------------


def test_initial_permissions():
    mesh = m.Mesh(4, 4)
    state = m.BeadState.initial(mesh)
    for y in range(4):
        for x in range(4):
            here = node(mesh, x, y)
            assert state.perm(here, TURN_ES) == (y == 0)
            assert state.perm(here, TURN_SW)
            assert state.perm(here, TURN_EN) == (y == 3)
            assert state.perm(here, TURN_NW)
    assert all(state.rows_of(segment) == (0, 3) for segment in state.segments)


def test_segments_split_at_disabled_nodes():
    mesh = m.Mesh(3, 5)
    enabled = set(mesh.nodes()) - {node(mesh, 1, 2)}
    found = m.segments(mesh, enabled)
    assert found == [m.Segment(0, 0, 4), m.Segment(1, 0, 1), m.Segment(1, 3, 4), m.Segment(2, 0, 4)]
    state = m.BeadState.initial(mesh, enabled)
    assert state.cw[node(mesh, 1, 0)] == m.BEAD_HERE
    assert state.ccw[node(mesh, 1, 1)] == m.BEAD_HERE
    assert state.cw[node(mesh, 1, 3)] == m.BEAD_HERE
    assert state.ccw[node(mesh, 1, 4)] == m.BEAD_HERE
    assert state.perm(node(mesh, 1, 1), TURN_EN) and not state.perm(node(mesh, 1, 0), TURN_EN)
    assert m.connectivity(mesh, node(mesh, 1, 1), enabled) == (False, True, True, True)


def test_moved_bead_permissions():
    mesh = m.Mesh(4, 4)
    state = m.BeadState.at_rows(mesh, {m.Segment(2, 0, 3): (2, 1)})
    column = [node(mesh, 2, y) for y in range(4)]
    assert [state.perm(n, TURN_ES) for n in column] == [True, True, True, False]
    assert [state.perm(n, TURN_SW) for n in column] == [False, False, True, True]
    assert [state.perm(n, TURN_EN) for n in column] == [False, True, True, True]
    assert [state.perm(n, TURN_NW) for n in column] == [True, True, False, False]
    assert state.rows_of(m.Segment(2, 0, 3)) == (2, 1)


def test_routing_bits_by_hand():
    mesh = m.Mesh(4, 4)
    state = m.BeadState.initial(mesh)
    bits = m.routing_bits(node(mesh, 1, 1), state)
    assert bits == {"Rne": True, "Rnw": True, "Ren": False, "Res": False,
                    "Rse": True, "Rsw": True, "Rwn": True, "Rws": True}
    bits = m.routing_bits(node(mesh, 1, 2), state)
    assert bits["Ren"] is False and bits["Res"] is False
    bits = m.routing_bits(node(mesh, 2, 3), state)
    assert bits["Ren"] is True and bits["Res"] is False and bits["Rnw"] is False
    bits = m.routing_bits(node(mesh, 2, 1), state)
    assert bits["Res"] is False
    bits = m.routing_bits(node(mesh, 2, 0), state)
    assert bits["Res"] is True and bits["Ren"] is False and bits["Rsw"] is False
    assert m.connectivity(mesh, node(mesh, 0, 0)) == (True, True, False, False)
    assert m.connectivity(mesh, node(mesh, 3, 3)) == (False, False, True, True)

    moved = m.BeadState.at_rows(mesh, {m.Segment(2, 0, 3): (2, 1)})
    bits = m.routing_bits(node(mesh, 1, 2), moved)
    assert bits["Res"] is True and bits["Ren"] is True
    bits = m.routing_bits(node(mesh, 2, 2), moved)
    assert bits["Rsw"] is False and bits["Rnw"] is False
    bits = m.routing_bits(node(mesh, 2, 0), moved)
    assert bits["Rnw"] is True


def test_routing_bits_read_zero_without_neighbor():
    mesh = m.Mesh(4, 4)
    turns = {"Rne": None, "Rnw": TURN_NW, "Ren": TURN_EN, "Res": TURN_ES,
             "Rse": None, "Rsw": TURN_SW, "Rwn": None, "Rws": None}
    sides = {"Rne": NORTH, "Rnw": NORTH, "Ren": EAST, "Res": EAST,
             "Rse": SOUTH, "Rsw": SOUTH, "Rwn": WEST, "Rws": WEST}

    # Check every bit at four bead rows, with and without disabled nodes
    for enabled in (None, set(mesh.nodes()) - {node(mesh, 1, 2), node(mesh, 2, 1)}):
        for cw_row, ccw_row in ((0, 3), (3, 0), (1, 2), (2, 1)):
            state = m.BeadState.initial(mesh, enabled)
            for segment in state.segments:
                state.place(segment, min(max(cw_row, segment.low), segment.high),
                            min(max(ccw_row, segment.low), segment.high))
            for here in state.enabled:
                bits = m.routing_bits(here, state)
                connected = m.connectivity(mesh, here, state.enabled)
                for name, port in sides.items():
                    neighbor = mesh.neighbor(here, port)
                    if not connected[port]:
                        expected = False
                    elif turns[name] is None:
                        expected = True
                    else:
                        expected = state.exported(neighbor, turns[name])
                    assert bits[name] is expected, (mesh.name(here), name)

    # Check (1,1) below a disabled (1,2) that would export NW, and the corner (0,0)
    state = m.BeadState.initial(mesh, set(mesh.nodes()) - {node(mesh, 1, 2)})
    assert m.routing_bits(node(mesh, 1, 1), m.BeadState.initial(mesh))["Rnw"] is True
    assert m.routing_bits(node(mesh, 1, 1), state)["Rnw"] is False
    assert m.routing_bits(node(mesh, 1, 1), state)["Rne"] is False
    corner = m.routing_bits(node(mesh, 0, 0), state)
    assert [name for name in turns if corner[name]] == ["Rne", "Rnw", "Res"]


def test_disabled_neighbor_masks_candidate():
    mesh = m.Mesh(4, 4)
    enabled = set(mesh.nodes()) - {node(mesh, 2, 1)}
    state = m.BeadState.initial(mesh, enabled)
    ports, found = m.legal(node(mesh, 1, 1), LOCAL, node(mesh, 3, 1), state)
    assert ports == frozenset() and found == ()
    ports, found = m.legal(node(mesh, 1, 1), LOCAL, node(mesh, 3, 3), state)
    assert ports == {NORTH} and [c.port for c in found] == [NORTH]
    assert m.routing_bits(node(mesh, 1, 1), state)["Res"] is False


# Each case: node, input, destination, column-2 beads (None for initial),
# legal set, and {port: (own turn, neighbor turn and its node)}.
HAND_CASES = [
    # North-east from the local port: E needs EN at (2,1), off at the initial beads
    ((1, 1), LOCAL, (3, 3), None, {NORTH}, {NORTH: (None, None), EAST: (None, (TURN_EN, (2, 1)))}),
    # Travelling east, destination north-east: EN at (1,2) is off, EN at (2,2) is off
    ((1, 2), WEST, (3, 3), None, set(), {NORTH: (TURN_EN, None), EAST: (None, (TURN_EN, (2, 2)))}),
    # Same row needs no bead
    ((0, 3), LOCAL, (2, 3), None, {EAST}, {EAST: (None, None)}),
    # Travelling south, destination south-west: SW at (1,1) and at (1,2) both on
    ((1, 2), NORTH, (0, 0), None, {SOUTH, WEST}, {SOUTH: (None, (TURN_SW, (1, 1))), WEST: (TURN_SW, None)}),
    # Travelling north, destination north-west: NW at (2,2) and at (2,1) both on
    ((2, 1), SOUTH, (0, 3), None, {NORTH, WEST}, {NORTH: (None, (TURN_NW, (2, 2))), WEST: (TURN_NW, None)}),
    # Travelling east, destination south-east: ES only in row 0
    ((2, 3), WEST, (3, 0), None, set(), {SOUTH: (TURN_ES, None), EAST: (None, (TURN_ES, (3, 3)))}),
    # South-east from the local port: S needs nothing, E needs ES at (2,1)
    ((1, 1), LOCAL, (3, 0), None, {SOUTH}, {SOUTH: (None, None), EAST: (None, (TURN_ES, (2, 1)))}),
    # Destination straight ahead needs no bead
    ((0, 0), LOCAL, (0, 3), None, {NORTH}, {NORTH: (None, None)}),
    # Destination here: local port only, whatever the input
    ((2, 2), SOUTH, (2, 2), None, {LOCAL}, {LOCAL: (None, None)}),
    ((2, 2), LOCAL, (2, 2), None, {LOCAL}, {LOCAL: (None, None)}),
    # Never back out of the input: S is dropped when entering from the south
    ((1, 2), SOUTH, (3, 0), None, set(), {EAST: (None, (TURN_ES, (2, 2)))}),
    # Column 2 with cw at row 2 and ccw at row 1
    ((1, 2), LOCAL, (2, 0), (2, 1), {EAST, SOUTH}, {EAST: (None, (TURN_ES, (2, 2))), SOUTH: (None, None)}),
    ((2, 2), WEST, (2, 0), (2, 1), {SOUTH}, {SOUTH: (TURN_ES, None)}),
    ((2, 1), NORTH, (0, 1), (2, 1), set(), {WEST: (TURN_SW, None)}),
    ((2, 3), NORTH, (1, 1), (2, 1), {SOUTH, WEST}, {SOUTH: (None, (TURN_SW, (2, 2))), WEST: (TURN_SW, None)}),
    ((2, 1), SOUTH, (1, 3), (2, 1), {WEST}, {NORTH: (None, (TURN_NW, (2, 2))), WEST: (TURN_NW, None)}),
    ((2, 0), SOUTH, (1, 3), (2, 1), {NORTH, WEST}, {NORTH: (None, (TURN_NW, (2, 1))), WEST: (TURN_NW, None)}),
    ((1, 0), LOCAL, (3, 2), (2, 1), {NORTH}, {NORTH: (None, None), EAST: (None, (TURN_EN, (2, 0)))}),
    ((1, 1), LOCAL, (3, 2), (2, 1), {NORTH, EAST}, {NORTH: (None, None), EAST: (None, (TURN_EN, (2, 1)))}),
]


@pytest.mark.parametrize("case", HAND_CASES, ids=lambda case: f"{case[0]}-{m.PORT_NAMES[case[1]]}-{case[2]}")
def test_legal_by_hand(case):
    (x, y), in_port, (dst_x, dst_y), column2, expected, dependencies = case
    mesh = m.Mesh(4, 4)
    rows = {} if column2 is None else {m.Segment(2, 0, 3): column2}
    state = m.BeadState.at_rows(mesh, rows)
    here = node(mesh, x, y)
    ports, found = m.legal(here, in_port, node(mesh, dst_x, dst_y), state)
    print(f"{mesh.name(here)} in {m.PORT_NAMES[in_port]}: " + ", ".join(str(c) for c in found))
    assert ports == frozenset(expected)

    # Compare every candidate and what it depends on
    assert {candidate.port for candidate in found} == set(dependencies)
    for candidate in found:
        own_turn, neighbor = dependencies[candidate.port]
        assert candidate.own == (None if own_turn is None else (here, own_turn))
        if neighbor is None:
            assert candidate.neighbor is None
        else:
            turn, (neighbor_x, neighbor_y) = neighbor
            assert candidate.neighbor == (node(mesh, neighbor_x, neighbor_y), turn)


def test_candidate_sides():
    mesh = m.Mesh(4, 4)
    state = m.BeadState.initial(mesh)
    sides = {}
    for here, in_port, dst in [((1, 1), LOCAL, (3, 3)), ((1, 1), LOCAL, (3, 0)),
                               ((1, 1), LOCAL, (0, 3)), ((1, 1), LOCAL, (0, 0))]:
        _, found = m.legal(node(mesh, *here), in_port, node(mesh, *dst), state)
        for candidate in found:
            if candidate.neighbor is not None:
                sides[(candidate.port, candidate.neighbor[1])] = candidate.side
    assert sides == {(EAST, TURN_EN): "left", (EAST, TURN_ES): "right",
                     (NORTH, TURN_NW): "left", (SOUTH, TURN_SW): "right"}


def test_legal_follows_any_state(request):
    rng = seeded(request)
    mesh = m.Mesh(4, 4)
    for _ in range(50):
        state = m.BeadState(mesh)
        for turn_views in (state.cw, state.ccw):
            for here in mesh.nodes():
                turn_views[here] = rng.choice((m.BEAD_BELOW, m.BEAD_HERE, m.BEAD_ABOVE))
        masks = m.legal_table(state)
        for here, in_port, dst in itertools.product(mesh.nodes(), m.PORTS, mesh.nodes()):
            ports, found = m.legal(here, in_port, dst, state)
            assert m.mask_of(ports) == masks[m.entry_index(mesh, here, in_port, dst)]
            assert ports == {c.port for c in found if c.permitted(state)}


# ---------------------------------------------------------------------------
# Deadlock freedom and reachability without faults
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("cols,rows", SQUARE_SIZES + [(12, 8)], ids=lambda v: str(v))
def test_initial_beads(cols, rows):
    mesh = m.Mesh(cols, rows)
    check_both(mesh, m.BeadState.initial(mesh), max_hops=cols + rows - 2)
    print(f"{cols}x{rows}: initial beads deadlock-free and reachable")


def _live_entries(mesh, here):
    """Entries that a walk can reach: the input faces a neighbor or is local."""
    return [
        (in_port, dst)
        for in_port in m.PORTS
        for dst in mesh.nodes()
        if in_port == LOCAL or mesh.neighbor(here, in_port) is not None
    ]


_PLACEMENT_JOBS = {}


def _check_placement_group(keys):
    mesh, tables = _PLACEMENT_JOBS["mesh"], _PLACEMENT_JOBS["tables"]
    for key in keys:
        masks = list(itertools.chain.from_iterable(tables[position][part] for position, part in enumerate(key)))
        route = m.route_fn_from_table(mesh, masks)
        for check in (m.check_deadlock_free, m.check_reachable):
            ok, witness = check(mesh, None, route)
            if not ok:
                return key, f"{check.__name__}: {witness}"
    return None


def test_every_placement_4x4():
    mesh = m.Mesh(4, 4)
    columns = m.segments(mesh)
    placements = list(itertools.product(range(4), range(4)))
    started = time.monotonic()

    # Find the columns whose beads each node's live entries depend on
    static = m.static_table(mesh, frozenset(mesh.nodes()))
    depends = []
    for here in mesh.nodes():
        used = set()
        for in_port, dst in _live_entries(mesh, here):
            for candidate in static[m.entry_index(mesh, here, in_port, dst)]:
                for pair in (candidate.own, candidate.neighbor):
                    if pair is not None:
                        used.add(mesh.coord(pair[0])[0])
        depends.append(tuple(sorted(used)))
    assert all(set(cols) <= {mesh.coord(here)[0], mesh.coord(here)[0] + 1} for here, cols in enumerate(depends))

    # Tabulate each node's masks for every placement of the columns it depends on
    tables = []
    part_of = []
    for here in mesh.nodes():
        first = m.entry_index(mesh, here, 0, 0)
        entries = static[first:first + m.NUM_PORTS * mesh.tiles]
        live = [m.entry_index(mesh, here, in_port, dst) - first for in_port, dst in _live_entries(mesh, here)]
        parts, ids, by_live = [], {}, {}
        for choice in itertools.product(placements, repeat=len(depends[here])):
            state = m.BeadState.at_rows(mesh, {columns[col]: rows for col, rows in zip(depends[here], choice)})
            masks = [m.mask_of(c.port for c in found if c.permitted(state)) for found in entries]
            live_key = tuple(masks[index] for index in live)
            if live_key not in by_live:
                by_live[live_key] = len(parts)
                parts.append(masks)
            ids[choice] = by_live[live_key]
        tables.append(parts)
        part_of.append(ids)

    # Reduce the joint placements to distinct routing functions
    distinct = set()
    for joint in itertools.product(placements, repeat=mesh.cols):
        distinct.add(tuple(part_of[here][tuple(joint[col] for col in depends[here])] for here in mesh.nodes()))
    print(f"4x4: {len(placements) ** mesh.cols} placements, {len(distinct)} distinct routing functions")
    assert len(distinct) >= len(placements) ** (mesh.cols - 1)

    # Check every distinct routing function
    _PLACEMENT_JOBS.update(mesh=mesh, tables=tables)
    keys = sorted(distinct)
    workers = max(1, min(8, len(os.sched_getaffinity(0))))
    groups = [keys[start::workers * 4] for start in range(workers * 4)]
    if workers > 1:
        with ProcessPoolExecutor(workers, mp_context=multiprocessing.get_context("fork")) as pool:
            results = list(pool.map(_check_placement_group, groups))
    else:
        results = [_check_placement_group(group) for group in groups]
    failures = [result for result in results if result is not None]
    print(f"4x4: checked in {time.monotonic() - started:.1f} s on {workers} processes")
    assert not failures, failures[0][1]


def test_random_placements_12x8(request):
    rng = seeded(request)
    mesh = m.Mesh(12, 8)
    for trial in range(12):
        rows = {segment: (rng.randrange(8), rng.randrange(8)) for segment in m.segments(mesh)}
        state = m.BeadState.at_rows(mesh, rows)
        check_both(mesh, state, max_hops=18)
        print(f"12x8 placement {trial}: ok")


def test_bead_moves_4x4():
    mesh = m.Mesh(4, 4)
    checked = 0
    for segment in m.segments(mesh):
        for cw_row, ccw_row in itertools.product(range(4), range(4)):
            state = m.BeadState.at_rows(mesh, {segment: (cw_row, ccw_row)})
            for bead, step in (("cw", 1), ("cw", -1), ("ccw", 1), ("ccw", -1)):
                row = (cw_row if bead == "cw" else ccw_row) + step
                if not 0 <= row < 4:
                    with pytest.raises(ValueError):
                        m.move_bead(state, segment, bead, step)
                    continue
                fenced, committed, settled = m.move_bead(state, segment, bead, step)
                assert settled.rows_of(segment) == ((row, ccw_row) if bead == "cw" else (cw_row, row))
                for stage in (fenced, committed):
                    check_both(mesh, stage, max_hops=6)
                    checked += 1
    print(f"4x4: {checked} intermediate migration states checked")


def test_migration_withdraws_one_turn():
    mesh = m.Mesh(4, 4)
    segment = m.Segment(1, 0, 3)
    state = m.BeadState.at_rows(mesh, {segment: (1, 2)})
    low, high = node(mesh, 1, 1), node(mesh, 1, 2)

    fenced, committed, settled = m.move_bead(state, segment, "cw", 1)
    assert fenced.perm(low, TURN_SW) and not fenced.exported(low, TURN_SW)
    assert not committed.perm(low, TURN_SW) and committed.perm(low, TURN_ES)
    assert not committed.perm(high, TURN_ES)
    assert settled.perm(high, TURN_ES) and settled.perm(high, TURN_SW)

    fenced, committed, settled = m.move_bead(state, segment, "ccw", -1)
    assert fenced.perm(high, TURN_NW) and not fenced.exported(high, TURN_NW)
    assert not committed.perm(high, TURN_NW) and committed.perm(high, TURN_EN)
    assert not committed.perm(low, TURN_EN)
    assert settled.perm(low, TURN_EN) and settled.perm(low, TURN_NW)


# ---------------------------------------------------------------------------
# The checks can fail
# ---------------------------------------------------------------------------


def _assert_cycle_is_closed(mesh, witness):
    assert witness.kind == "cycle" and len(witness.path) >= 4
    for position, (here, port, _) in enumerate(witness.path):
        following = witness.path[(position + 1) % len(witness.path)][0]
        assert mesh.neighbor(here, port) == following


def test_right_boundary_cw_closes_cycle():
    mesh = m.Mesh(4, 4)
    state = m.BeadState.initial(mesh)

    # Give column 2 a second cw bead at the top, so ES at (2,2) sits above SW at (2,1)
    state.cw[node(mesh, 2, 2)] = m.BEAD_ABOVE
    state.cw[node(mesh, 2, 3)] = m.BEAD_HERE
    assert state.perm(node(mesh, 2, 2), TURN_ES) and state.perm(node(mesh, 2, 1), TURN_SW)

    ok, witness = m.check_deadlock_free(mesh, None, m.make_route_fn(state))
    print(witness)
    assert not ok
    _assert_cycle_is_closed(mesh, witness)
    assert (node(mesh, 2, 2), SOUTH) in [(here, port) for here, port, _ in witness.path]


def test_right_boundary_ccw_closes_cycle():
    mesh = m.Mesh(4, 4)
    state = m.BeadState.initial(mesh)

    # Give column 2 a second ccw bead at the bottom, so EN at (2,1) sits below NW at (2,2)
    state.ccw[node(mesh, 2, 1)] = m.BEAD_BELOW
    state.ccw[node(mesh, 2, 0)] = m.BEAD_HERE
    assert state.perm(node(mesh, 2, 1), TURN_EN) and state.perm(node(mesh, 2, 2), TURN_NW)

    ok, witness = m.check_deadlock_free(mesh, None, m.make_route_fn(state))
    print(witness)
    assert not ok
    _assert_cycle_is_closed(mesh, witness)
    assert (node(mesh, 2, 1), NORTH) in [(here, port) for here, port, _ in witness.path]


def _productive(mesh, here, dst):
    x, y = mesh.coord(here)
    dst_x, dst_y = mesh.coord(dst)
    ports = set()
    if dst_y > y:
        ports.add(NORTH)
    if dst_y < y:
        ports.add(SOUTH)
    if dst_x > x:
        ports.add(EAST)
    if dst_x < x:
        ports.add(WEST)
    return ports


def test_xy_routing_passes():
    mesh = m.Mesh(5, 4)

    def xy(here, in_port, dst):
        if here == dst:
            return {LOCAL}
        ports = _productive(mesh, here, dst)
        horizontal = ports & {EAST, WEST}
        return horizontal or ports

    assert m.check_deadlock_free(mesh, None, xy) == (True, None)
    assert m.check_reachable(mesh, None, xy, max_hops=7) == (True, None)
    ok, witness = m.check_reachable(mesh, None, xy, max_hops=6)
    assert not ok and witness.kind == "path too long"


def test_fully_adaptive_deadlocks():
    mesh = m.Mesh(2, 2)

    def adaptive(here, in_port, dst):
        return {LOCAL} if here == dst else _productive(mesh, here, dst)

    ok, witness = m.check_deadlock_free(mesh, None, adaptive)
    print(witness)
    assert not ok
    _assert_cycle_is_closed(mesh, witness)
    assert m.check_reachable(mesh, None, adaptive) == (True, None)


def test_reachability_failures():
    mesh = m.Mesh(3, 3)
    good = m.make_route_fn(m.BeadState.initial(mesh))
    centre = node(mesh, 1, 1)

    # Break one reachable state per kind: (node, input, destination) and its outputs
    corner = node(mesh, 2, 2)
    faults = {
        "dead end": ((centre, WEST, node(mesh, 2, 1)), set()),
        "180-degree turn": ((centre, WEST, node(mesh, 2, 1)), {WEST}),
        "ejects away from destination": ((centre, WEST, node(mesh, 2, 1)), {LOCAL}),
        "leaves the mesh": ((corner, LOCAL, node(mesh, 2, 0)), {EAST}),
        "passes destination": ((corner, LOCAL, corner), {LOCAL, SOUTH}),
    }

    def broken(kind):
        where, outputs = faults[kind]

        def route(here, in_port, dst):
            return outputs if (here, in_port, dst) == where else good(here, in_port, dst)
        return route

    for kind in faults:
        ok, witness = m.check_reachable(mesh, None, broken(kind))
        print(witness)
        assert not ok and witness.kind == kind
        assert witness.path[0][1] == LOCAL

    # Route the centre's own packets into a disabled neighbor
    enabled = set(mesh.nodes()) - {node(mesh, 2, 1)}
    around = m.make_route_fn(m.BeadState.initial(mesh, enabled))

    def into_disabled(here, in_port, dst):
        if here == centre and in_port == LOCAL and dst != centre:
            return {EAST}
        return around(here, in_port, dst)

    ok, witness = m.check_reachable(mesh, enabled, into_disabled)
    print(witness)
    assert not ok and witness.kind == "enters a disabled node"
    assert witness.path == [(centre, LOCAL)]


def test_livelock_found():
    mesh = m.Mesh(3, 3)
    good = m.make_route_fn(m.BeadState.initial(mesh))
    centre = node(mesh, 1, 1)
    ring = {(0, 0): NORTH, (0, 1): NORTH, (0, 2): EAST, (1, 2): EAST,
            (2, 2): SOUTH, (2, 1): SOUTH, (2, 0): WEST, (1, 0): WEST}

    def circling(here, in_port, dst):
        if dst == centre and here != centre:
            return {ring[mesh.coord(here)]}
        return good(here, in_port, dst)

    ok, witness = m.check_reachable(mesh, None, circling)
    print(witness)
    assert not ok and witness.kind == "livelock"
    assert witness.path[-1] in witness.path[:-1]


# ---------------------------------------------------------------------------
# Throughput bound
# ---------------------------------------------------------------------------


def test_bisection_bound():
    assert round(m.bisection_bound(m.Mesh(12, 8)), 3) == 0.330
    assert m.bisection_bound(m.Mesh(4, 4)) == pytest.approx(4 * 15 / 64)
    assert m.bisection_bound(m.Mesh(4, 2)) == pytest.approx(2 * 7 / 16)
    mesh = m.Mesh(4, 2)
    enabled = set(mesh.nodes()) - {node(mesh, 1, 0)}
    assert m.bisection_bound(mesh, enabled) == pytest.approx(1 * 6 / 12)


# ---------------------------------------------------------------------------
# Table generator
# ---------------------------------------------------------------------------


def test_gen_tables(tmp_path):
    out = tmp_path / "tables"
    result = subprocess.run(
        [sys.executable, os.path.join(HERE, "gen_tables.py"), "--cols", "2", "--rows", "2", "--out", str(out)],
        capture_output=True, text=True, check=False,
    )
    print(result.stdout)
    assert result.returncode == 0, result.stderr
    lines = (out / "legal.hex").read_text().splitlines()
    assert len(lines) == 2 * 2 * 5 * 2 * 2
    assert all(len(line) == 2 and int(line, 16) < 32 for line in lines)

    # Spot entries worked by hand, index (node*5 + in_port)*4 + dst
    assert lines[(0 * 5 + LOCAL) * 4 + 3] == "01"
    assert lines[(3 * 5 + SOUTH) * 4 + 0] == "08"
    assert lines[(2 * 5 + LOCAL) * 4 + 1] == "04"
    assert lines[(1 * 5 + NORTH) * 4 + 1] == "10"
    assert "gen_tables.py --cols 2 --rows 2" in (out / "legal.txt").read_text()

    # Compare the default size against the model
    out = tmp_path / "default"
    assert subprocess.run([sys.executable, os.path.join(HERE, "gen_tables.py"), "--cols", "12", "--rows", "8",
                           "--out", str(out)], capture_output=True, check=False).returncode == 0
    mesh = m.Mesh(12, 8)
    expected = m.legal_table(m.BeadState.initial(mesh))
    assert [int(line, 16) for line in (out / "legal.hex").read_text().splitlines()] == expected


# Neighbor bit that carries each LBDR permission, by direction and turn
SIDE_OF = {(NORTH, TURN_NW): "left", (EAST, TURN_EN): "left", (EAST, TURN_ES): "right", (SOUTH, TURN_SW): "right"}


class BitState:
    """Bead state seen by one node as raw perm_i, nbr_left_i and nbr_right_i bits."""

    def __init__(self, mesh, node, perm, left, right):
        self.mesh = mesh
        self.node = node
        self.bits = {"perm": perm, "left": left, "right": right}

    def perm(self, node, turn):
        assert node == self.node
        return bool(self.bits["perm"] >> turn & 1)

    def exported(self, node, turn):
        port = next(port for port in m.DIRECTIONS if self.mesh.neighbor(self.node, port) == node)
        return bool(self.bits[SIDE_OF[(port, turn)]] >> port & 1)


def test_route_words_follow_candidates(request):
    rng = seeded(request)
    for cols, rows in ((4, 4), (12, 8)):
        mesh = m.Mesh(cols, rows)
        table = m.static_table(mesh, frozenset(mesh.nodes()))
        for _ in range(20000):
            here, in_port, dst = rng.randrange(mesh.tiles), rng.choice(m.PORTS), rng.randrange(mesh.tiles)
            found = table[m.entry_index(mesh, here, in_port, dst)]
            word = gen_tables.route_word(found)
            perm, left, right = rng.randrange(16), rng.randrange(16), rng.randrange(16)
            state = BitState(mesh, here, perm, left, right)
            expected = m.mask_of(c.port for c in found if c.permitted(state))
            assert gen_tables.legal_of_words(word, perm, left, right) == expected
            assert word >> gen_tables.ROUTE_CAND & 0x1F == m.mask_of(c.port for c in found)


def test_missing_neighbor_only_removes_its_candidate(request):
    rng = seeded(request)
    for cols, rows in ((4, 4), (12, 8)):
        mesh = m.Mesh(cols, rows)
        for _ in range(200):
            enabled = {here for here in mesh.nodes() if rng.random() < 0.8}
            here = rng.choice(sorted(enabled))
            for in_port, dst in itertools.product(m.PORTS, enabled):
                full = m.candidates(mesh, here, in_port, dst)
                kept = [c for c in full if c.port == LOCAL or mesh.neighbor(here, c.port) in enabled]
                assert list(m.candidates(mesh, here, in_port, dst, enabled)) == kept


def test_route_tables_by_hand(tmp_path):
    assert subprocess.run([sys.executable, os.path.join(HERE, "gen_tables.py"), "--cols", "4", "--rows", "4",
                           "--out", str(tmp_path)], capture_output=True, check=False).returncode == 0
    routes = (tmp_path / "route.hex").read_text().splitlines()
    nodes = (tmp_path / "node.hex").read_text().splitlines()
    assert len(routes) == 4 * 4 * 5 * 4 * 4 and len(nodes) == 16

    # (1,1) from the local port to (3,3): N, and E needing Ren
    assert routes[(5 * 5 + LOCAL) * 16 + 15] == "000006020"

    # (1,1) from the west to (2,0): E needing Res, and S turning ES here
    assert routes[(5 * 5 + WEST) * 16 + 2] == "00010c002"

    # (0,0) at the initial beads: N and E connected, EN forbidden, no Ren, nothing from S or W
    assert nodes[0] == "31b3"


def test_gen_tables_rejects_bad_size(tmp_path):
    result = subprocess.run(
        [sys.executable, os.path.join(HERE, "gen_tables.py"), "--cols", "17", "--rows", "2", "--out", str(tmp_path)],
        capture_output=True, text=True, check=False,
    )
    assert result.returncode == 2 and "cols=17" in result.stderr


def run_gen_tables(out, *options):
    result = subprocess.run(
        [sys.executable, os.path.join(HERE, "gen_tables.py"), *options, "--out", str(out)],
        capture_output=True, text=True, check=False,
    )
    print(result.stdout)
    return result


def read_hex(path):
    return [int(line, 16) for line in path.read_text().splitlines()]


def test_gen_epoch_tables_single(tmp_path):
    assert run_gen_tables(tmp_path, "--cols", "4", "--rows", "4", "--epochs", "single").returncode == 0
    tiles = 16
    boot = read_hex(tmp_path / "fresh0" / "legal.hex")
    assert boot == m.legal_table(m.BeadState.initial(m.Mesh(4, 4)))

    # An epoch from the fault-free mesh forms the same regions as a boot with the tile held
    for node in range(tiles):
        epoch = read_hex(tmp_path / "fresh0" / f"e{1 << node:x}" / "legal.hex")
        assert epoch == read_hex(tmp_path / f"fresh{1 << node:x}" / "legal.hex")
        for here in range(tiles):
            for in_port in range(5):
                base = (here * 5 + in_port) * tiles
                assert epoch[base + node] == 0
                if here == node:
                    assert epoch[base:base + tiles] == [0] * tiles
        limits = read_hex(tmp_path / "fresh0" / f"e{1 << node:x}" / "limits.hex")
        assert limits[node] == 0 and all(word >> gen_tables.LIMIT_VALID & 1 for i, word in enumerate(limits) if i != node)


def test_gen_epoch_tables_scenario(tmp_path):
    assert run_gen_tables(tmp_path, "--cols", "4", "--rows", "4", "--epochs", "retire-one").returncode == 0
    retired = 1 << (2 * 4 + 2)
    for folder in ("fresh0", f"fresh0/e{retired:x}", f"fresh{retired:x}"):
        for name in ("legal.hex", "route.hex", "limits.hex"):
            assert (tmp_path / folder / name).is_file()
    assert f"fresh0/e{retired:x}: retire-one-epoch1" in (tmp_path / "epochs.txt").read_text()
    result = run_gen_tables(tmp_path / "none", "--cols", "4", "--rows", "4", "--epochs", "no-such-scenario")
    assert result.returncode == 2 and "no scenario" in result.stderr


def test_region_tables_finding1(tmp_path):
    import bk_regions
    import gen_region_tables

    out = tmp_path / "finding1"
    result = run_gen_tables(out, "--cols", "8", "--rows", "8", "--pattern", "finding1")
    assert result.returncode == 0, result.stderr
    mesh = m.Mesh(8, 8)
    pattern = gen_region_tables.Pattern("finding1", mesh, gen_region_tables.pattern_feeds(mesh, "finding1"))
    region_map = pattern.region_map
    slots = gen_tables.region_records()

    # Compare the legal sets with the region model at the initial beads
    legal = read_hex(out / "legal.hex")
    assert legal == region_map.legal_table(region_map.initial_beads())

    # Check two records worked by hand: the north-west corner on the extension to M (3,0),
    # and the south-east corner on the extension to m (5,7)
    records = read_hex(out / "records.hex")
    assert len(records) == mesh.tiles * slots
    north_west = records[node(mesh, 3, 4) * slots:(node(mesh, 3, 4) + 1) * slots]
    south_east = records[node(mesh, 5, 2) * slots:(node(mesh, 5, 2) + 1) * slots]
    assert north_west == [0x54D0D1A0] + [0] * (slots - 1)
    assert south_east == [0x54D0D1D7] + [0] * (slots - 1)
    assert records[node(mesh, 0, 0) * slots] == 0

    # Check the masks of the west column above M and below the region top, and the disabled tile
    statuses = read_hex(out / "masks.hex")
    assert statuses[node(mesh, 4, 3)] == 0
    assert statuses[node(mesh, 3, 5)] & 0x1F == 0x10 | 1 << TURN_ES
    assert statuses[node(mesh, 3, 1)] & 0x1F == 0x10 | 1 << TURN_ES | 1 << TURN_SW

    # Forced and only ports carry the forced bit, LBDR candidates never do
    routes = read_hex(out / "route.hex")
    forced_entries = 0
    for node_index in region_map.enabled:
        for in_port in m.PORTS:
            for dst in region_map.enabled:
                exclusive, forced, kept = region_map.static_entry(node_index, in_port, dst)
                word = routes[m.entry_index(mesh, node_index, in_port, dst)]
                unconditional = exclusive if exclusive is not None else forced
                assert word >> gen_tables.ROUTE_FORCED & 0x1F == m.mask_of(unconditional)
                assert word >> gen_tables.ROUTE_CAND & 0x1F == m.mask_of(unconditional | {c.port for c in kept})
                forced_entries += bool(unconditional) and node_index != dst
    assert forced_entries > 0

    # Check the label and the size words
    words = read_hex(out / "region.hex")
    assert words[:3] == [8, 8, slots]
    assert words[3].to_bytes(gen_tables.LABEL_CHARS, "big").lstrip(b"\0") == b"finding1"
    assert bk_regions.form(mesh, pattern.formation.faulty).disabled == pattern.formation.disabled


def test_region_fault_list_matches_pattern(tmp_path):
    assert run_gen_tables(tmp_path / "named", "--cols", "5", "--rows", "5", "--pattern", "review-s1").returncode == 0
    assert run_gen_tables(tmp_path / "listed", "--cols", "5", "--rows", "5", "--faults", "2,4").returncode == 0
    for name in ("legal.hex", "route.hex", "node.hex", "records.hex", "masks.hex"):
        assert (tmp_path / "named" / name).read_text() == (tmp_path / "listed" / name).read_text(), name


def test_region_tables_reject_bad_patterns(tmp_path):
    for options, message in (
        (("--pattern", "harvest-9"), "no pattern harvest-9"),
        (("--faults", "5,1"), "outside the 5x5 mesh"),
        (("--faults", "1;2"), "cannot read fault"),
    ):
        result = run_gen_tables(tmp_path, "--cols", "5", "--rows", "5", *options)
        assert result.returncode == 2 and message in result.stderr, result.stderr


def read_sets(folder, cols, rows):
    """{fault set: (flags, disabled set)} of a sets.hex."""
    digits = (cols * rows + 3) // 4
    found = {}
    with open(os.path.join(folder, "sets.hex"), encoding="ascii") as handle:
        for line in handle:
            word = line.strip()
            assert len(word) == 1 + 2 * digits, word
            faults, disabled = int(word[1:1 + digits], 16), int(word[1 + digits:], 16)
            found[faults] = (int(word[0], 16), disabled)
    with open(os.path.join(folder, "summary.hex"), encoding="ascii") as handle:
        assert [int(line, 16) for line in handle] == [cols, rows, len(found)]
    return found


def tile_mask(*tiles):
    return sum(1 << tile for tile in tiles)


def test_disabled_sets_by_hand(tmp_path):
    # Columns 1 and 4 of 6x4: column 0 is sacrificed at boot and column 5 at the retirement
    out = tmp_path / "6x4"
    result = subprocess.run(
        [sys.executable, os.path.join(HERE, "gen_disabled_sets.py"), "--cols", "6", "--rows", "4",
         "--harvest", "1,13,19,4,16", "--retire", "22", "--out", str(out)],
        capture_output=True, text=True, check=False)
    print(result.stdout)
    assert result.returncode == 0, result.stderr
    sets = read_sets(str(out), 6, 4)
    boot = tile_mask(0, 6, 12, 18, 1, 7, 13, 19, 4, 10, 16)
    assert sets[tile_mask(1, 13, 19, 4, 16)] == (1, boot)
    assert sets[boot | tile_mask(22)] == (1, boot | tile_mask(22, 5, 11, 17, 23))

    # The retirement of the AXI retire_load test disables tile 9 by the formation rules alone
    out = tmp_path / "4x4"
    result = subprocess.run(
        [sys.executable, os.path.join(HERE, "gen_disabled_sets.py"), "--cols", "4", "--rows", "4",
         "--harvest", "5", "--retire", "13", "--out", str(out)],
        capture_output=True, text=True, check=False)
    assert result.returncode == 0, result.stderr
    sets = read_sets(str(out), 4, 4)
    assert sets[tile_mask(5)] == (0, tile_mask(5))
    assert sets[tile_mask(5, 13)] == (0, tile_mask(5, 9, 13))
    assert sets[0] == (0, 0)
    assert all(tile_mask(tile) in sets for tile in range(16))


def test_disabled_sets_reject_bad_tiles(tmp_path):
    for options, message in ((("--harvest", "16"), "outside the 4x4 mesh"), (("--retire", "a"), "cannot read tile")):
        result = subprocess.run(
            [sys.executable, os.path.join(HERE, "gen_disabled_sets.py"), "--cols", "4", "--rows", "4",
             "--out", str(tmp_path), *options], capture_output=True, text=True, check=False)
        assert result.returncode == 2 and message in result.stderr, result.stderr

#!/usr/bin/env python3
"""Circuit load at the switch routers of use case 1."""

import argparse
import collections
import itertools
import pathlib
import re

MOVES = {"N": (0, -1), "E": (1, 0), "S": (0, 1), "W": (-1, 0)}
OPPOSITE = {"N": "S", "S": "N", "E": "W", "W": "E", "L": "L"}
PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "common" / "lnc_pkg.sv"


def package_default(pattern, fallback):
    """A default of the package, or the fallback when the package cannot be read."""
    try:
        found = re.search(pattern, PACKAGE.read_text())
    except OSError:
        return fallback
    return int(found.group(1)) if found else fallback


def parse_links(text, width):
    """Links given as tile pairs, for example 8-12,9-13."""
    dead = set()
    for pair in text.split(","):
        first, second = (int(tile) for tile in pair.split("-"))
        a = (first % width, first // width)
        b = (second % width, second // width)
        if abs(a[0] - b[0]) + abs(a[1] - b[1]) != 1:
            raise SystemExit(f"ERROR: {pair} is not a link between neighbors")
        dead.add(frozenset((a, b)))
    return dead


def xy_path(source, target):
    """Routers and the output port taken at each, source first."""
    x, y = source
    steps = []
    while (x, y) != target:
        if x != target[0]:
            port = "E" if target[0] > x else "W"
        else:
            port = "S" if target[1] > y else "N"
        steps.append(((x, y), port))
        dx, dy = MOVES[port]
        x, y = x + dx, y + dy
    return steps


def neighbors(here, width, height, dead):
    for dx, dy in MOVES.values():
        there = (here[0] + dx, here[1] + dy)
        if 0 <= there[0] < width and 0 <= there[1] < height and frozenset((here, there)) not in dead:
            yield there


def hop_shares(source, target, width, height, dead):
    """Share of the shortest live paths that takes each hop, with the hop's index on the path."""
    depth = {source: 0}
    order = [source]
    for here in order:
        for there in neighbors(here, width, height, dead):
            if there not in depth:
                depth[there] = depth[here] + 1
                order.append(there)
    if target not in depth:
        return None, []
    ways_from = {source: 1}
    for here in order:
        for there in neighbors(here, width, height, dead):
            if depth[there] == depth[here] + 1:
                ways_from[there] = ways_from.get(there, 0) + ways_from[here]
    ways_to = {target: 1}
    for here in reversed(order):
        if here == target or depth[here] >= depth[target]:
            continue
        total = sum(ways_to.get(there, 0) for there in neighbors(here, width, height, dead)
                    if depth.get(there) == depth[here] + 1)
        if total:
            ways_to[here] = total
    shares = []
    for here in order:
        if here not in ways_to or depth[here] >= depth[target]:
            continue
        for there in neighbors(here, width, height, dead):
            if depth.get(there) == depth[here] + 1 and there in ways_to:
                share = ways_from[here] * ways_to[there] / ways_to[source]
                shares.append((here, there, depth[here], share))
    return depth[target], shares


def circuit_times(hops, arguments):
    """Context time, first-hop bind time and the hold and tag time of each hop of a circuit of hops links."""
    forward, ack, k = arguments.forward, arguments.ack, arguments.k
    packet = arguments.packet_flits
    if arguments.design == "old":
        context = arguments.fixed + arguments.per_hop * (hops + 1)
        held = [arguments.per_hop * (hops - index) for index in range(hops)]
        return context, context, held, held

    # Commit of each hop, from the first probe leaving the switch router
    # A hop commits on ACK(0) once the probe is K hops past it, and on COMPLETE near the end.
    complete_at = hops * forward + arguments.turn
    commit = []
    for index in range(hops):
        if index + k + 1 <= hops - 1:
            commit.append((index + k + 1) * forward + (k + 1) * ack)
        else:
            commit.append(complete_at + (hops - index) * ack)
    bind = commit[0]
    context = arguments.launch + complete_at + hops * ack + arguments.rest

    # Head crosses each hop at wormhole speed once the hop is committed
    held = []
    tags = []
    head = bind
    for index in range(hops):
        if index:
            head = max(head + arguments.hop, commit[index])
        allocated = index * forward
        held.append(head + packet - 1 + arguments.credit - allocated)
        tags.append(complete_at + (hops - index) * ack - allocated)
    vc_time = arguments.launch + bind + packet
    return context, vc_time, held, tags


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--dead", required=True, help="dead links as tile pairs, for example 8-12,9-13")
    parser.add_argument("--design", choices=("old", "new"), default="new",
                        help="old: one circuit per normal VC, hop held until COMPLETE; new: two contexts per "
                             "normal VC, hop freed by the tail, two circuit tags per recovery VC")
    parser.add_argument("--load", type=float, default=0.1, help="flits per tile and cycle")
    parser.add_argument("--flits", type=float, default=3.8, help="flits per transaction")
    parser.add_argument("--packet-flits", type=float, help="flits per packet, half a transaction by default")
    parser.add_argument("--no-self", action="store_true", help="no traffic from a tile to itself")
    parser.add_argument("--vcs", type=int, default=package_default(r"NUM_VC_DEFAULT\s*=\s*(\d+)", 2),
                        help="normal VCs per class")
    parser.add_argument("--rvcs", type=int, default=package_default(r"NUM_RVC_DEFAULT\s*=\s*(\d+)", 3),
                        help="recovery VCs per class")
    parser.add_argument("--contexts", type=int, default=2, help="switch contexts per normal VC (new design)")
    parser.add_argument("--tags", type=int, default=2, help="circuit tags per recovery VC (new design)")
    parser.add_argument("--k", type=int, default=package_default(r"k_distance:\s*3'd(\d+)", 2),
                        help="hops between the probe front and the released data, 0 to 4")
    parser.add_argument("--forward", type=float, default=6.0, help="probe cycles per hop")
    parser.add_argument("--ack", type=float, default=3.0, help="ACK and COMPLETE cycles per hop")
    parser.add_argument("--launch", type=float, default=6.0, help="cycles from the VC front to the first probe")
    parser.add_argument("--turn", type=float, default=0.0, help="cycles from the probe's arrival to COMPLETE "
                        "at the destination")
    parser.add_argument("--rest", type=float, default=23.0, help="context cycles after COMPLETE is back, "
                        "fitted to the 18 + 13 per hop measured with today's 8, 7 and 6")
    parser.add_argument("--hop", type=float, default=4.0, help="cycles per hop of a head on a bound circuit")
    parser.add_argument("--credit", type=float, default=6.0, help="cycles from the tail's grant to its credit back")
    parser.add_argument("--fixed", type=float, default=18.0, help="old design: context cycles besides the hops")
    parser.add_argument("--per-hop", type=float, default=13.0, help="old design: context and hold cycles per hop")
    parser.add_argument("--top", type=int, default=10)
    parser.add_argument("--summary", action="store_true", help="print only the worst figures")
    arguments = parser.parse_args()
    if not 0 <= arguments.k <= 4:
        raise SystemExit("ERROR: K must lie between 0 and 4")
    if arguments.packet_flits is None:
        arguments.packet_flits = arguments.flits / 2

    width, height = arguments.width, arguments.height
    dead = parse_links(arguments.dead, width)
    tiles = [(x, y) for y in range(height) for x in range(width)]
    targets = len(tiles) - 1 if arguments.no_self else len(tiles)
    rate = arguments.load / arguments.flits / targets
    print(f"{width} x {height}, {len(dead)} dead links, {arguments.load} flits per tile and cycle, "
          f"{arguments.flits} flits per transaction, {arguments.packet_flits} per packet, "
          f"{arguments.vcs} VCs and {arguments.rvcs} RVCs per class, {arguments.design} design", flush=True)
    if arguments.design == "new":
        print(f"forward {arguments.forward:g}, ACK {arguments.ack:g}, launch {arguments.launch:g} cycles, "
              f"K {arguments.k}, {arguments.contexts} contexts per VC, {arguments.tags} tags per RVC", flush=True)

    # Rate and service time of the circuits at every switch router input port and class
    load = collections.defaultdict(float)
    work = collections.defaultdict(float)
    blocked = collections.defaultdict(float)
    held = collections.defaultdict(float)
    tagged = collections.defaultdict(float)
    destinations = collections.defaultdict(lambda: collections.defaultdict(float))
    packets = 0.0
    switching = 0.0
    for source, target in itertools.product(tiles, tiles):
        if arguments.no_self and source == target:
            continue
        for mclass, start, end in ((0, source, target), (1, target, source)):
            packets += rate
            in_port = "L"
            for router, port in xy_path(start, end):
                dx, dy = MOVES[port]
                neighbor = (router[0] + dx, router[1] + dy)
                if frozenset((router, neighbor)) in dead:
                    hops, shares = hop_shares(router, end, width, height, dead)
                    if hops is None:
                        break
                    context, vc_time, hold, tags = circuit_times(hops, arguments)
                    key = (router, in_port, mclass)
                    load[key] += rate
                    destinations[key][end] += rate
                    work[key] += rate * context
                    blocked[key] += rate * vc_time
                    switching += rate

                    # Spread the circuits evenly over the shortest live paths
                    for here, there, index, share in shares:
                        held[(here, there, mclass)] += rate * share * hold[index]
                        tagged[(here, there, mclass)] += rate * share * tags[index]
                    break
                in_port = OPPOSITE[port]

    # Use of the contexts and VCs of every switch port, and of the recovery VCs of every link
    contexts = arguments.vcs * (1 if arguments.design == "old" else arguments.contexts)
    port_use = {key: max(work[key] / contexts, blocked[key] / arguments.vcs) for key in load}
    link_use = {}
    for key in held:
        link_use[key] = held[key] / arguments.rvcs
        if arguments.design == "new":
            link_use[key] = max(link_use[key], tagged[key] / (arguments.rvcs * arguments.tags))
    print(f"{100.0 * switching / packets:.1f}% of packets switch", flush=True)

    if not arguments.summary:
        print("switch router, in port, class: circuits per cycle, mean context time, context use, "
              "VC use by switching packets, chance that two circuits go to one destination")
        for key in sorted(load, key=lambda key: -port_use[key])[:arguments.top]:
            router, port, mclass = key
            same = sum((share / load[key]) ** 2 for share in destinations[key].values())
            print(f"  ({router[0]},{router[1]}) {port} class {mclass}: {load[key]:.4f} "
                  f"{work[key] / load[key]:6.1f} {work[key] / contexts:5.2f} {blocked[key] / arguments.vcs:5.2f} "
                  f"{same:5.2f}")
        print("link, class: use of its recovery VCs by holds, use of their circuit tags")
        for key in sorted(link_use, key=lambda key: -link_use[key])[:arguments.top]:
            here, there, mclass = key
            tag_use = tagged[key] / (arguments.rvcs * arguments.tags) if arguments.design == "new" else 0.0
            print(f"  ({here[0]},{here[1]}) to ({there[0]},{there[1]}) class {mclass}: "
                  f"{held[key] / arguments.rvcs:5.2f} {tag_use:5.2f}")

    # Worst figures per class
    for mclass in (0, 1):
        ports = [key for key in port_use if key[2] == mclass]
        links = [key for key in link_use if key[2] == mclass]
        worst_port = max(ports, key=lambda key: port_use[key]) if ports else None
        worst_link = max(links, key=lambda key: link_use[key]) if links else None
        port_text = (f"{port_use[worst_port]:.2f} at ({worst_port[0][0]},{worst_port[0][1]}) {worst_port[1]}"
                     if worst_port else "none")
        link_text = (f"{link_use[worst_link]:.2f} from ({worst_link[0][0]},{worst_link[0][1]}) to "
                     f"({worst_link[1][0]},{worst_link[1][1]})" if worst_link else "none")
        print(f"class {mclass}: worst switch port use {port_text}, worst link use {link_text}", flush=True)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Circuit load at the switch routers of use case 1."""

import argparse
import collections
import itertools

MOVES = {"N": (0, -1), "E": (1, 0), "S": (0, 1), "W": (-1, 0)}
OPPOSITE = {"N": "S", "S": "N", "E": "W", "W": "E", "L": "L"}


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--dead", required=True, help="dead links as tile pairs, for example 8-12,9-13")
    parser.add_argument("--load", type=float, default=0.1, help="flits per tile and cycle")
    parser.add_argument("--flits", type=float, default=3.8, help="flits per transaction")
    parser.add_argument("--vcs", type=int, default=2, help="normal VCs per class")
    parser.add_argument("--fixed", type=float, default=18.0, help="context cycles per circuit besides its hops")
    parser.add_argument("--per-hop", type=float, default=13.0, help="context cycles per circuit hop")
    parser.add_argument("--rvcs", type=int, default=3, help="recovery VCs per class")
    parser.add_argument("--top", type=int, default=10)
    arguments = parser.parse_args()

    width, height = arguments.width, arguments.height
    dead = parse_links(arguments.dead, width)
    tiles = [(x, y) for y in range(height) for x in range(width)]
    rate = arguments.load / arguments.flits / len(tiles)
    print(f"{width} x {height}, {len(dead)} dead links, {arguments.load} flits per tile and cycle, "
          f"{arguments.flits} flits per transaction, {rate * len(tiles):.4f} transactions per tile and cycle",
          flush=True)

    # Rate and service time of the circuits at every switch router input port and class
    load = collections.defaultdict(float)
    work = collections.defaultdict(float)
    held = collections.defaultdict(float)
    destinations = collections.defaultdict(lambda: collections.defaultdict(float))
    packets = 0.0
    switching = 0.0
    for source, target in itertools.product(tiles, tiles):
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
                    key = (router, in_port, mclass)
                    load[key] += rate
                    destinations[key][end] += rate
                    work[key] += rate * (arguments.fixed + arguments.per_hop * (hops + 1))
                    switching += rate

                    # A hop is held from the probe's arrival until COMPLETE passes it back
                    # The circuits are spread evenly over the shortest live paths.
                    for here, there, index, share in shares:
                        held[(here, there, mclass)] += rate * share * arguments.per_hop * (hops - index)
                    break
                in_port = OPPOSITE[port]
    print(f"{100.0 * switching / packets:.1f}% of packets switch", flush=True)
    print("switch router, in port, class: circuits per cycle, mean context time, use of its normal VCs' "
          "contexts, chance that two circuits go to one destination")
    ranked = sorted(load, key=lambda key: -work[key])
    for key in ranked[:arguments.top]:
        router, port, mclass = key
        service = work[key] / load[key]
        same = sum((share / load[key]) ** 2 for share in destinations[key].values())
        print(f"  ({router[0]},{router[1]}) {port} class {mclass}: {load[key]:.4f} {service:6.1f} "
              f"{work[key] / arguments.vcs:5.2f} {same:5.2f}")
    print("link, class: use of its recovery VCs by circuit holds")
    for key in sorted(held, key=lambda key: -held[key])[:arguments.top]:
        here, there, mclass = key
        print(f"  ({here[0]},{here[1]}) to ({there[0]},{there[1]}) class {mclass}: {held[key] / arguments.rvcs:5.2f}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Latency breakdown of use case 1 from a packet trace of the top testbench."""

import argparse
import collections
import statistics
import sys

LOCAL = 0
PORT_NAMES = ["L", "N", "E", "S", "W"]
MSG_NAMES = ["rd_req", "wr_req", "rd_resp", "wr_resp", "s_data", "s_credit", "s_sync", "msg7"]
PKT_DATA = 0
PKT_PROBE = 1
PKT_NOTICE = 2
NUM_VC = 2
NUM_RVC = 3
CIRC_OPS = {1: "ACK", 2: "COMPLETE", 3: "NACK", 4: "KILL", 5: "ABORT"}


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def tile_name(x, y):
    return f"({x},{y})"


class Head:
    """Fields of a data head or a probe, from bits 63:0."""

    def __init__(self, value):
        self.dst = (field(value, 0, 4), field(value, 4, 4))
        self.src = (field(value, 8, 4), field(value, 12, 4))
        self.mclass = field(value, 16, 1)
        self.ptype = field(value, 25, 2)
        self.msg = field(value, 38, 3)
        self.ret = field(value, 27, 11)
        # Probe fields share the identity bits
        self.switch_tile = self.src
        self.launch_seq = field(value, 27, 12)
        self.switch_context = field(value, 39, 5)

    def key(self):
        return (self.ptype, self.msg, self.ret, self.mclass, self.src, self.dst)


class Packet:
    def __init__(self, head, cycle, segment):
        self.head = head
        self.segment = segment
        self.inject = cycle
        self.eject = None
        self.hops = []  # router, in port, vc, write cycle, switch flag
        self.departs = []  # router, out port, vc, cycle
        self.switch = None  # router, port, vc, cycle of the switching write
        self.parts = {}
        self.header = None


def percentile(values, fraction):
    if not values:
        return float("nan")
    ordered = sorted(values)
    index = min(len(ordered) - 1, max(0, int(round(fraction * (len(ordered) - 1)))))
    return ordered[index]


def summary(values):
    if not values:
        return "    -       -       -    0"
    return f"{statistics.fmean(values):7.1f} {percentile(values, 0.99):7.0f} {max(values):7.0f} {len(values):4d}"


def read_trace(path):
    events = []
    clock = None
    with open(path) as trace:
        for line in trace:
            words = line.split()
            if not words:
                continue
            if words[0] == "CLOCK":
                clock = (int(words[1]), int(words[2]))
            else:
                events.append(words)
    if clock is None:
        sys.exit("ERROR: the trace has no CLOCK line")
    return events, clock


def build(events, clock):
    """Follow every packet through the routers, and every transaction through the ports."""
    first_edge, period = clock
    segment = -1
    packets = []
    open_packets = {}
    fronts = collections.defaultdict(list)  # router, port -> list of (cycle, mask)
    controls = collections.defaultdict(list)  # router, port, vc -> list of (cycle, kind)
    probes = collections.defaultdict(list)  # switch router -> list of (cycle, head, out port, router)
    circ = collections.Counter()
    axi = []
    for words in events:
        kind = words[0]
        if kind == "RST":
            if words[2] == "0":
                segment += 1
                open_packets.clear()
            continue
        if kind == "A":
            time_ps = int(words[1])
            cycle = (time_ps - first_edge) / period + 1
            axi.append((cycle, (int(words[2]), int(words[3])), words[4], words[5:], segment))
            continue
        cycle = int(words[1])
        router = (int(words[2]), int(words[3]))
        if kind == "W":
            port, vc, switch = int(words[4]), int(words[5]), int(words[6])
            head = Head(int(words[7], 16))
            if head.ptype == PKT_PROBE:
                continue
            if port == LOCAL:
                packet = Packet(head, cycle, segment)
                packet.header = int(words[8], 16) if len(words) > 8 else None
                packets.append(packet)
                open_packets[head.key()] = packet
            packet = open_packets.get(head.key())
            if packet is None:
                continue
            packet.hops.append((router, port, vc, cycle, switch))
            if switch and packet.switch is None:
                packet.switch = (router, port, vc, cycle)
        elif kind == "D":
            port, vc = int(words[4]), int(words[5])
            head = Head(int(words[7], 16))
            if head.ptype == PKT_PROBE:
                probes[head.switch_tile].append((cycle, head, port, router))
                continue
            packet = open_packets.get(head.key())
            if head.ptype == PKT_NOTICE and packet is None:
                continue
            if packet is None:
                continue
            packet.departs.append((router, port, vc, cycle))
            if port == LOCAL and router == head.dst:
                packet.eject = cycle
                del open_packets[head.key()]
        elif kind == "F":
            port = int(words[4])
            fronts[(router, port)].append((cycle, int(words[5], 16)))
        elif kind == "V":
            port = int(words[4])
            for name, text in zip(("bind", "release", "rewind", "sink"), words[5:9]):
                mask = int(text, 16)
                vc = 0
                while mask:
                    if mask & 1:
                        controls[(router, port, vc)].append((cycle, name))
                    mask >>= 1
                    vc += 1
        elif kind == "C":
            if words[5] == "rx":
                circ[(segment, CIRC_OPS.get(int(words[6]), words[6]))] += 1
    return packets, fronts, controls, probes, circ, axi


def first_after(items, cycle, test=lambda item: True):
    for item in items:
        if item[0] >= cycle and test(item):
            return item
    return None


def front_rise(fronts, router, port, vc, cycle):
    """First cycle, at or after a cycle, in which the VC's switching front bit is set."""
    state = 0
    for when, mask in fronts[(router, port)]:
        if when > cycle and (state >> vc) & 1:
            return cycle
        if when >= cycle and (mask >> vc) & 1:
            return when
        state = mask
    return cycle if (state >> vc) & 1 else None


def switch_parts(packet, fronts, controls, probes, not_before):
    """Split the wait at the switch router of a switching packet."""
    router, port, vc, arrived = packet.switch
    front = front_rise(fronts, router, port, vc, max(arrived, not_before))
    if front is None:
        front = max(arrived, not_before)
    timeline = controls[(router, port, vc)]
    leaves = [departed[3] for departed in packet.departs if departed[0] == router and departed[3] >= front]
    leave = leaves[-1] if leaves else packet.eject
    binds = [item[0] for item in timeline if item[1] == "bind" and front <= item[0] <= leave]
    bind = binds[-1] if binds else leave
    # A bind in hold mode comes with COMPLETE, so the release that follows belongs to a later packet
    later = first_after(timeline, bind + 1, lambda item: item[1] in ("bind", "rewind"))
    release = first_after(timeline, bind, lambda item: item[1] == "release")
    if release and later and release[0] > later[0]:
        release = None
    finished = max(release[0], leave) if release else leave
    rewinds = [item for item in timeline if item[1] == "rewind" and front <= item[0] <= leave]

    # Probes of this packet leave the switch router from its own context
    per_class = NUM_VC + NUM_RVC
    context = port * 2 * NUM_VC + (vc // per_class) * NUM_VC + vc % per_class
    own = [item for item in probes[router]
           if item[3] == router and front <= item[0] <= bind and item[1].switch_context == context
           and item[1].dst == packet.head.dst]
    first_probe = own[0][0] if own else front
    sequences = []
    for item in own:
        if item[1].launch_seq not in [seq for seq, _ in sequences]:
            sequences.append((item[1].launch_seq, item[0]))
    last_probe = sequences[-1][1] if sequences else first_probe
    return {
        "xy_before": arrived - packet.inject,
        "vc_queue": front - arrived,
        "launch": first_probe - front,
        "retries": last_probe - first_probe,
        "setup": bind - last_probe,
        "bind_to_leave": leave - bind,
        "circuit_data": packet.eject - leave,
        "attempts": len(sequences),
        "rewinds": len(rewinds),
        "context_busy": finished - front,
        "held_until": release[0] if release else None,
        "finished": finished,
        "leave": leave,
    }


def analyse(packets, fronts, controls, probes, segment_names):
    by_vc = collections.defaultdict(list)
    for packet in packets:
        for router, port, vc, cycle, switch in packet.hops:
            by_vc[(router, port, vc)].append(packet)
    # A switching head reaches the front of its VC only after the packet ahead has finished
    queues = collections.defaultdict(list)
    for packet in packets:
        if packet.switch is not None and packet.eject is not None:
            queues[packet.switch[:3]].append(packet)
    for members in queues.values():
        finished = 0
        for packet in sorted(members, key=lambda member: member.switch[3]):
            packet.parts = switch_parts(packet, fronts, controls, probes, finished)
            finished = packet.parts["finished"]

    report = []
    for segment, name in segment_names.items():
        done = [p for p in packets if p.segment == segment and p.eject is not None and p.head.ptype == PKT_DATA]
        if not done:
            continue
        latency = [p.eject - p.inject + 2 for p in done]
        switching = [p for p in done if p.switch is not None]
        plain = [p for p in done if p.switch is None]
        report.append(f"== {name}: {len(done)} packets, {len(switching)} switching")
        report.append("part                                     mean     p99   worst    n")
        report.append(f"{'packet NI to NI, all':38s} {summary(latency)}")
        report.append(f"{'  not switching':38s} {summary([p.eject - p.inject + 2 for p in plain])}")
        report.append(f"{'  switching':38s} {summary([p.eject - p.inject + 2 for p in switching])}")
        for part in ("xy_before", "vc_queue", "launch", "retries", "setup", "bind_to_leave", "circuit_data",
                     "attempts", "rewinds", "context_busy"):
            report.append(f"{'    ' + part:38s} {summary([p.parts[part] for p in switching if p.parts])}")
        total = sum(latency)
        share = sum(p.eject - p.inject + 2 for p in switching)
        report.append(f"switching packets carry {100.0 * share / total:.1f}% of the summed latency")
        for part in ("xy_before", "vc_queue", "launch", "retries", "setup", "bind_to_leave", "circuit_data"):
            part_sum = sum(p.parts[part] for p in switching if p.parts)
            report.append(f"  {part:14s} {100.0 * part_sum / total:5.1f}% of all packet latency")

        # Queue at the switch router behind other switching packets of the same VC
        behind = collections.Counter()
        for packet in switching:
            ahead = [other for other in switching if other.switch[:3] == packet.switch[:3]
                     and other.switch[3] < packet.switch[3] and other.parts["finished"] > packet.switch[3]]
            behind[min(len(ahead), 3)] += 1
        report.append("switching heads by unfinished circuits ahead in their VC (3 means 3 or more): "
                      + ", ".join(f"{count} ahead {number}" for count, number in sorted(behind.items())))

        # Plain packets held behind a switching packet at some router
        held = []
        for packet in plain:
            extra = 0
            for router, port, vc, cycle, switch in packet.hops:
                for other in by_vc[(router, port, vc)]:
                    if other is packet:
                        break
                    if other.switch is not None and other.switch[0] == router and other.parts \
                            and other.parts["finished"] > cycle:
                        extra = 1
            if extra:
                held.append(packet)
        report.append(f"plain packets written behind an unfinished switching packet: {len(held)}, "
                      f"mean latency {statistics.fmean([p.eject - p.inject + 2 for p in held]) if held else 0:.1f}")

        # Flows by switch router and message
        flows = collections.defaultdict(list)
        for packet in switching:
            flows[(packet.switch[0], PORT_NAMES[packet.switch[1]], MSG_NAMES[packet.head.msg])].append(packet)
        report.append("switch router, in port, message: count, mean latency, mean vc_queue, mean setup, mean data")
        for flow, members in sorted(flows.items(), key=lambda item: -sum(p.eject - p.inject for p in item[1])):
            report.append(f"  {tile_name(*flow[0])} {flow[1]} {flow[2]:8s} {len(members):4d} "
                          f"{statistics.fmean([p.eject - p.inject + 2 for p in members]):7.1f} "
                          f"{statistics.fmean([p.parts['vc_queue'] for p in members]):7.1f} "
                          f"{statistics.fmean([p.parts['setup'] for p in members]):7.1f} "
                          f"{statistics.fmean([p.parts['circuit_data'] for p in members]):7.1f}")

        # Latency by source and destination tile
        by_tile = collections.defaultdict(list)
        for packet in done:
            by_tile[("src", packet.head.src)].append(packet.eject - packet.inject + 2)
            by_tile[("dst", packet.head.dst)].append(packet.eject - packet.inject + 2)
        worst = sorted(by_tile.items(), key=lambda item: -statistics.fmean(item[1]))[:6]
        report.append("highest mean latency by tile: " + ", ".join(
            f"{side} {tile_name(*tile)} {statistics.fmean(values):.1f} ({len(values)})" for (side, tile), values in worst))
    return report


def transactions(packets, axi, segment_names, clock):
    """Join the port handshakes and the packets of every transaction."""
    first_edge, period = clock
    requests = collections.defaultdict(list)
    responses = {}
    for packet in packets:
        if packet.head.ptype != PKT_DATA:
            continue
        if packet.head.msg in (0, 1) and packet.header is not None:
            address = packet.header & ((1 << 64) - 1)
            attributes = packet.header >> 64
            ident = field(attributes, 25, 8)
            requests[(packet.head.src, address, ident, packet.head.msg)].append(packet)
        elif packet.head.msg in (2, 3):
            responses[(packet.head.dst, packet.head.src, packet.head.ret, packet.segment, packet.inject)] = packet
    response_by_request = collections.defaultdict(list)
    for (source, target, ret, segment, inject), packet in sorted(responses.items(), key=lambda item: item[0][4]):
        response_by_request[(source, target, ret, segment)].append(packet)

    target_start = collections.defaultdict(list)
    finish = collections.defaultdict(list)
    accepted = []
    for cycle, tile, kind, rest, segment in axi:
        if kind in ("saw", "sar"):
            valid = (int(rest[3]) - first_edge) / period + 1
            accepted.append((cycle, tile, kind, int(rest[0]), int(rest[1], 16), valid, segment))
        elif kind in ("maw", "mar"):
            target_start[(tile, int(rest[1], 16))].append(cycle)
        elif kind in ("sb", "sr"):
            finish[(tile, kind, int(rest[0]))].append(cycle)

    used = collections.Counter()
    rows = []
    order = collections.Counter()
    for cycle, tile, kind, ident, address, valid, segment in accepted:
        write = kind == "saw"
        request_list = requests.get((tile, address, ident, 1 if write else 0), [])
        index = used[(tile, address, ident, write)]
        used[(tile, address, ident, write)] += 1
        finish_key = (tile, "sb" if write else "sr", ident)
        done_index = order[finish_key]
        order[finish_key] += 1
        if index >= len(request_list):
            continue
        request = request_list[index]
        if request.eject is None:
            continue
        target = request.head.dst
        candidates = response_by_request.get((tile, target, request.head.ret, request.segment), [])
        response = next((r for r in candidates if r.inject >= request.eject and r.eject is not None), None)
        if response is None:
            continue
        done_list = finish.get(finish_key, [])
        done = done_list[done_index] if done_index < len(done_list) else None
        starts = target_start.get((target, address), [])
        target_cycle = next((s for s in starts if s >= request.eject), None)
        rows.append({
            "segment": request.segment,
            "port_wait": cycle - valid,
            "ni_queue": request.inject - cycle,
            "request_net": request.eject - request.inject,
            "target": response.inject - request.eject,
            "target_port": (target_cycle - request.eject) if target_cycle is not None else None,
            "response_net": response.eject - response.inject,
            "ni_release": (done - response.eject) if done is not None else None,
            "total": (done - cycle) if done is not None else None,
            "request": request,
            "response": response,
        })

    report = []
    for segment, name in segment_names.items():
        chosen = [row for row in rows if row["segment"] == segment]
        if not chosen:
            continue
        report.append(f"== {name}: {len(chosen)} transactions joined, mesh cycles")
        report.append("part                                     mean     p99   worst    n")
        for part in ("port_wait", "ni_queue", "request_net", "target", "response_net", "ni_release", "total"):
            values = [row[part] for row in chosen if row[part] is not None]
            report.append(f"{part:38s} {summary(values)}")
        for label, pick in (("request switched", lambda row: row["request"].switch is not None),
                            ("response switched", lambda row: row["response"].switch is not None)):
            values = [row["total"] for row in chosen if row["total"] is not None and pick(row)]
            report.append(f"{'total, ' + label:38s} {summary(values)}")
        by_source = collections.defaultdict(list)
        for row in chosen:
            by_source[row["request"].head.src].append(row["ni_queue"])
        worst = sorted(by_source.items(), key=lambda item: -statistics.fmean(item[1]))[:5]
        report.append("highest mean ni_queue by source: " + ", ".join(
            f"{tile_name(*tile)} {statistics.fmean(values):.1f}" for tile, values in worst))
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace", help="trace written with +trace=FILE")
    arguments = parser.parse_args()

    print(f"reading {arguments.trace}", flush=True)
    events, clock = read_trace(arguments.trace)
    packets, fronts, controls, probes, circ, axi = build(events, clock)
    print(f"{len(events)} events, {len(packets)} packets, {len(axi)} port handshakes", flush=True)
    segment_names = {0: "fault-free", 1: "dead links"}
    for line in analyse(packets, fronts, controls, probes, segment_names):
        print(line)
    for line in transactions(packets, axi, segment_names, clock):
        print(line)
    for segment, name in segment_names.items():
        counts = {op: count for (seg, op), count in circ.items() if seg == segment}
        print(f"{name}: circuit messages received: {counts}")


if __name__ == "__main__":
    main()

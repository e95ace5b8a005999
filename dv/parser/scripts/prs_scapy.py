#!/usr/bin/env python3
# Gerlach-DPRS parser scapy known answers

import argparse
import os
import random
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import prs_graph as graph_data  # noqa: E402

try:
    from scapy.all import (
        IP,
        TCP,
        UDP,
        Dot1Q,
        Ether,
        IPv6,
        IPv6ExtHdrDestOpt,
        IPv6ExtHdrHopByHop,
        NoPayload,
        PadN,
        Raw,
        raw,
    )
    from scapy.layers.inet import IPOption_NOP, IPOption_Router_Alert, in4_pseudoheader
    from scapy.layers.inet6 import HBHOptUnknown, in6_pseudoheader
    from scapy.layers.vxlan import VXLAN
    from scapy.utils import checksum
except ImportError as error:
    print(f"FAIL scapy cannot be imported: {error}")
    sys.exit(1)

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
CASES = os.path.join(REPO, "dv", "tests", "cases")

HEADERS = graph_data.HEADERS
PHV_BYTES = graph_data.PHV_BYTES
WINDOW = 256
WINDOW_BEATS_BYTES = 256
MAX_LOOKUPS = 10
EXT_BYTES = 64

CAUSE_NO_MATCH = 1 << 0
CAUSE_DEPTH = 1 << 1
CAUSE_WINDOW = 1 << 2
CAUSE_SHORT = 1 << 3
CAUSE_ODD = 1 << 4
CAUSE_UPSTREAM = 1 << 5

PORT_SOURCE = 40000
PORT_DESTINATION = 40001
PORT_VXLAN = graph_data.PORT_VXLAN

L4_KINDS = {"udp": 17, "tcp": 6, "inner_udp": 17, "inner_tcp": 6}
L4_CSUM_OFFSET = {17: 6, 6: 16}
IP_KINDS = {"ipv4", "ipv6", "inner_ipv4", "inner_ipv6"}


class Failure(Exception):
    pass


# Case list


def parse_token(token):
    name, _, rest = token.partition(":")
    options = {}
    for item in filter(None, rest.split(",")):
        key, _, value = item.partition("=")
        options[key] = value
    return name, options


def number(text):
    return int(text, 0)


def read_cases(suite):
    path = os.path.join(CASES, f"parser_{suite}.txt")
    if not os.path.isfile(path):
        raise Failure(f"no case list {path}")
    cases = []
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) not in (2, 3):
                raise Failure(f"{path}:{line_number}: expected name | layers [| options]")
            items = fields[2].split() if len(fields) == 3 else []
            options = dict(item.partition("=")[::2] for item in items)
            for key in options:
                if key not in ("cut", "tuser"):
                    raise Failure(f"{path}:{line_number}: unknown option '{key}'")
            cases.append((fields[0], fields[1], options))
    names = [case[0] for case in cases]
    if len(set(names)) != len(names):
        raise Failure(f"{path}: duplicate case names")
    return cases


# Packet building


def ip_options(count):
    if count == 0:
        return []
    if count % 4 or count > 40:
        raise Failure(f"IPv4 option length {count} is not a multiple of 4 up to 40")
    return [IPOption_Router_Alert()] + [IPOption_NOP()] * (count - 4)


def tcp_options(count):
    if count == 0:
        return []
    if count % 4 or count > 40:
        raise Failure(f"TCP option length {count} is not a multiple of 4 up to 40")
    return [("MSS", 1460)] + [("NOP", None)] * (count - 4)


def extension(kind, options):
    length = int(options.get("len", "8"))
    if length % 8 or not 8 <= length <= 2048:
        raise Failure(f"extension header length {length} is not 8 to 2048 in steps of 8")
    layer_class = IPv6ExtHdrHopByHop if kind == "hbh" else IPv6ExtHdrDestOpt

    # Fill with options of at most 256 bytes, so that each one's data fits its length byte.
    # fill=count gives an option of unknown type 0x1E with counting data in place of PadN, so
    # that every byte of the header can be told apart in the PHV.
    fill = options.get("fill", "pad")
    if fill not in ("pad", "count"):
        raise Failure(f"extension fill '{fill}' is not pad or count")
    padding = []
    left = length - 2
    while left:
        size = min(left, 256)
        if fill == "count":
            first = length - 2 - left + 1
            data = bytes((first + index) & 0xFF for index in range(size - 2))
            padding.append(HBHOptUnknown(otype=0x1E, optdata=data))
        else:
            padding.append(PadN(optdata=bytes(size - 2)))
        left -= size
    fields = {"options": padding}
    if "nh" in options:
        fields["nh"] = number(options["nh"])
    return layer_class(**fields)


def build_layer(name, options, following):
    if name == "eth":
        fields = {"dst": options.get("dst", "02:00:00:00:00:0b"), "src": options.get("src", "02:00:00:00:00:0a")}
        if "type" in options:
            fields["type"] = number(options["type"])
        return Ether(**fields)
    if name == "vlan":
        fields = {"vlan": int(options.get("vid", "1")), "prio": int(options.get("pcp", "0"))}
        if "type" in options:
            fields["type"] = number(options["type"])
        return Dot1Q(**fields)
    if name == "ipv4":
        fields = {
            "src": options.get("src", "192.0.2.1"),
            "dst": options.get("dst", "198.51.100.7"),
            "ttl": int(options.get("ttl", "64")),
            "id": int(options.get("id", "4660")),
            "options": ip_options(int(options.get("opts", "0"))),
        }
        for key in ("proto", "ihl", "frag"):
            if key in options:
                fields[key] = number(options[key])
        if options.get("mf") == "1":
            fields["flags"] = "MF"
        return IP(**fields)
    if name == "ipv6":
        fields = {"src": options.get("src", "2001:db8::1"), "dst": options.get("dst", "2001:db8::7"),
                  "hlim": int(options.get("hlim", "64"))}
        if "nh" in options:
            fields["nh"] = number(options["nh"])
        return IPv6(**fields)
    if name in ("hbh", "dest"):
        return extension(name, options)
    if name == "udp":
        dport = PORT_VXLAN if following == "vxlan" else int(options.get("dport", PORT_DESTINATION))
        chksum = 0 if options.get("csum") == "0" else None
        return UDP(sport=int(options.get("sport", PORT_SOURCE)), dport=dport, chksum=chksum)
    if name == "tcp":
        return TCP(sport=int(options.get("sport", PORT_SOURCE)), dport=int(options.get("dport", PORT_DESTINATION)),
                   seq=int(options.get("seq", "1000")), flags="PA",
                   options=tcp_options(int(options.get("opts", "0"))))
    if name == "vxlan":
        return VXLAN(flags=0x08, vni=int(options.get("vni", "1")))
    raise Failure(f"unknown layer '{name}'")


def build_packet(spec, rng):
    tokens = [parse_token(token) for token in spec.split()]
    layers = []
    payload_length = 0
    tune = None
    for position, (name, options) in enumerate(tokens):
        following = tokens[position + 1][0] if position + 1 < len(tokens) else None
        if name == "payload":
            payload_length = int(options.get("len", "0"))
            tune = options.get("tune")
            continue
        layers.append(build_layer(name, options, following))
    if not layers or not isinstance(layers[0], Ether):
        raise Failure(f"'{spec}' does not start with eth")

    packet = layers[0]
    for layer in layers[1:]:
        packet = packet / layer
    payload = bytes(rng.randrange(256) for _ in range(payload_length))
    if payload:
        packet = packet / Raw(payload)
    frame = raw(packet)
    if tune:
        frame = tune_checksum(packet, payload_length, tune)
    return frame


def first_l4(packet):
    layer = packet
    while not isinstance(layer, NoPayload):
        if isinstance(layer, (UDP, TCP)):
            return layer
        layer = layer.payload
    return None


def tune_checksum(packet, payload_length, target):
    # Set the first payload word to the checksum found with that word zero, so
    # the sum becomes 0xFFFF and the computed checksum 0x0000 (UDP sends 0xFFFF)
    if payload_length < 2:
        raise Failure("tuning needs a payload of at least 2 bytes")
    packet = packet.copy()
    load = bytearray(packet[Raw].load)
    load[0:2] = b"\0\0"
    packet[Raw].load = bytes(load)
    checksum_value = first_l4(Ether(raw(packet))).chksum
    load[0:2] = struct.pack("!H", checksum_value)
    packet[Raw].load = bytes(load)
    frame = raw(packet)
    result = first_l4(Ether(frame))
    wanted = 0xFFFF if isinstance(result, UDP) else 0x0000
    if target != "zero" or result.chksum != wanted:
        raise Failure(f"tuning gave checksum {result.chksum:04x}, wanted {wanted:04x}")
    return frame


# Expected parse from scapy's dissection


def header_bytes(layer):
    whole = raw(layer)
    return whole[: len(whole) - len(raw(layer.payload))]


class Step:
    """One lookup as scapy sees it: a header kind, or a lookahead when kind is None."""

    def __init__(self, kind, layer, length, done=False, program=None, no_match=False, instance=None):
        self.kind = kind
        self.layer = layer
        self.length = length
        self.done = done
        self.program = program
        self.no_match = no_match
        self.instance = instance


def expect_class(layer, classes, what):
    if not isinstance(layer, classes):
        raise Failure(f"{what} is dissected as {type(layer).__name__}")
    return layer


def l4_step(kind, layer):
    if kind.endswith("tcp"):
        return Step(kind, layer, 20, done=True)
    return Step(kind, layer, 8, done=True)


def protocol_steps(packet):
    """The lookups of the standard graph, decided from scapy's field values."""
    steps = []
    layer = packet
    prefix = ""
    while True:
        # Ethernet and VLAN tags
        steps.append(Step(prefix + "eth", layer, 14))
        ethertype = layer.type
        tags = 0
        tag_limit = 1 if prefix else 2
        while ethertype == graph_data.ETHERTYPE_VLAN and tags < tag_limit:
            layer = expect_class(layer.payload, Dot1Q, "a VLAN tag")
            kind = "inner_vlan" if prefix else f"vlan{tags}"
            steps.append(Step(kind, layer, 4))
            ethertype = layer.type
            tags += 1
        if ethertype not in (graph_data.ETHERTYPE_IPV4, graph_data.ETHERTYPE_IPV6):
            steps[-1].done = True
            return steps
        layer = layer.payload

        # IP
        if ethertype == graph_data.ETHERTYPE_IPV4:
            layer = expect_class(layer, IP, "an IPv4 header")
            first_byte = raw(layer)[0]
            if prefix:
                if first_byte != 0x45:
                    steps.append(Step(None, layer, 0, done=True))
                    return steps
            else:
                if first_byte >> 4 != 4 or layer.ihl < 5:
                    steps.append(Step(None, layer, 0, no_match=True))
                    return steps
                steps.append(Step(None, layer, 0, program=graph_data.ipv4_program(layer.ihl)))
            steps.append(Step(prefix + "ipv4", layer, 4 * layer.ihl))
            protocol = layer.proto if layer.frag == 0 else None
        else:
            layer = expect_class(layer, IPv6, "an IPv6 header")
            steps.append(Step(prefix + "ipv6", layer, 40))
            protocol = layer.nh
            if not prefix and protocol in (graph_data.PROTO_HOP_BY_HOP, graph_data.PROTO_DEST_OPTIONS):
                layer = expect_class(layer.payload, (IPv6ExtHdrHopByHop, IPv6ExtHdrDestOpt), "an extension header")
                length = 8 + 8 * layer.len
                steps.append(Step(None, layer, 0, instance=graph_data.EXT_INSTANCES.get(length)))
                steps.append(Step("ipv6_ext", layer, length))
                protocol = layer.nh
        if protocol not in (graph_data.PROTO_UDP, graph_data.PROTO_TCP):
            steps[-1].done = True
            return steps

        # L4 and VXLAN
        if protocol == graph_data.PROTO_TCP:
            layer = expect_class(layer.payload, TCP, "a TCP header")
            steps.append(l4_step(prefix + "tcp", layer))
            return steps
        layer = expect_class(layer.payload, UDP, "a UDP header")
        steps.append(l4_step(prefix + "udp", layer))
        if prefix or layer.dport != PORT_VXLAN:
            return steps
        steps[-1].done = False
        layer = expect_class(layer.payload, VXLAN, "a VXLAN header")
        steps.append(Step("vxlan", layer, 8))
        layer = expect_class(layer.payload, Ether, "an inner Ethernet header")
        prefix = "inner_"


class Expected:
    def __init__(self):
        self.bitmap = 0
        self.program = graph_data.PROG_DEFAULT
        self.offset = 0
        self.l4_csum = 0
        self.l4_sum = 0
        self.cause = 0
        self.phv = bytearray(PHV_BYTES)

    def record(self, name):
        error = int(self.cause != 0)
        return (f"E {name} {self.bitmap:08x} {self.program:x} {self.offset:02x} {self.l4_csum:04x} "
                f"{self.l4_sum:04x} {error} {self.cause:02x} {self.phv.hex()}")

    def fields(self):
        return (self.bitmap, self.program, self.offset, self.l4_csum, self.l4_sum, self.cause, bytes(self.phv))


def l4_length(l4_kind, l4_layer, l4_start, ip_kind, ip_layer, ip_start):
    if L4_KINDS[l4_kind] == graph_data.PROTO_UDP:
        return l4_layer.len
    if ip_layer is None:
        return 0
    ip_length = ip_layer.len if ip_kind.endswith("ipv4") else ip_layer.plen + 40
    return (ip_length - (l4_start - ip_start)) & 0xFFFF


def scapy_sum(frame, taken, offset):
    """C and m with scapy's pseudo-header and checksum code, or None without an L4 header."""
    l4 = None
    ip = None
    for kind, layer, start in taken:
        if kind in L4_KINDS:
            l4 = (kind, layer, start)
            break
        if kind in IP_KINDS:
            ip = (kind, layer, start)
    if l4 is None:
        return None

    kind, layer, start = l4
    protocol = L4_KINDS[kind]
    csum_offset = L4_CSUM_OFFSET[protocol]
    ip_kind, ip_layer, ip_start = ip if ip else (None, None, None)
    length = l4_length(kind, layer, start, ip_kind, ip_layer, ip_start)

    # Build the pseudo-header with scapy, the length given as the parser takes it
    if ip is None:
        pseudo = bytes(8) + struct.pack("!HH", protocol, length)
    elif ip_kind.endswith("ipv4"):
        header = ip_layer.copy()
        header.len = None
        pseudo = in4_pseudoheader(protocol, header, length)
    else:
        pseudo = raw(in6_pseudoheader(protocol, layer, length))

    covered = bytearray(frame[start:offset])
    covered[csum_offset:csum_offset + 2] = b"\0\0"
    total = ~checksum(pseudo + bytes(covered)) & 0xFFFF

    field = layer.chksum
    if field == 0 and protocol != graph_data.PROTO_UDP:
        field = 0xFFFF
    return field, total, start, kind, length


def expected_from_scapy(frame, full_frame, tuser):
    """Expected PHV and metadata of frame, a prefix of full_frame as scapy built it."""
    packet = Ether(full_frame)
    steps = protocol_steps(packet)
    result = Expected()
    size = len(frame)
    limit = size if size <= WINDOW_BEATS_BYTES else None
    position = 0
    taken = []

    for lookup, step in enumerate(steps[:MAX_LOOKUPS]):
        if step.no_match:
            result.cause |= CAUSE_NO_MATCH
            break
        end = position + step.length
        if end > WINDOW - 1:
            result.cause |= CAUSE_WINDOW
        if limit is not None and end > limit:
            result.cause |= CAUSE_SHORT
        if result.cause & (CAUSE_WINDOW | CAUSE_SHORT):
            break

        # Place the header bytes from scapy's dissection
        if step.kind is not None:
            data = header_bytes(step.layer)[: step.length]
            if len(data) != step.length or full_frame[position:end] != data:
                raise Failure(f"{step.kind} at byte {position} does not match scapy's dissection")
            header = HEADERS[step.kind]
            result.bitmap |= 1 << header.instance
            placed = data[: max(0, min(EXT_BYTES, PHV_BYTES - header.base))]
            result.phv[header.base:header.base + len(placed)] = placed
            taken.append((step.kind, step.layer, position))
        if step.program is not None:
            result.program = step.program
        if step.instance is not None:
            result.bitmap |= 1 << step.instance
        position = end
        if step.done:
            break
        if lookup == MAX_LOOKUPS - 1:
            result.cause |= CAUSE_DEPTH
            break
    else:
        raise Failure("the graph walk ran out of headers without an end")
    result.offset = position

    sums = scapy_sum(frame, taken, position)
    if sums:
        result.l4_csum, result.l4_sum, start, _, _ = sums
        if (position - start) % 2:
            result.cause |= CAUSE_ODD
    if tuser and size <= WINDOW_BEATS_BYTES:
        result.cause |= CAUSE_UPSTREAM
    if result.cause:
        result.program = graph_data.PROG_ERROR
    return result, sums


# Reference walk of the TCAM graph


def ones_add(left, right):
    total = left + right
    return (total & 0xFFFF) + (total >> 16)


def walk_graph(entries, frame, tuser, gen=0):
    """The parse of frame through the entries, read straight from the specification."""
    size = len(frame)
    limit = size if size <= WINDOW_BEATS_BYTES else None
    window = bytes(frame[:WINDOW]) + bytes(max(0, WINDOW - size))

    def byte(index):
        return window[index] if index < WINDOW else 0

    def word(index):
        return byte(index) << 8 | byte(index + 1)

    result = Expected()
    result.program = graph_data.PROG_DEFAULT
    state = graph_data.STATES[graph_data.START_STATE]
    offsets = graph_data.START_OFFSETS
    position = 0
    ip_marks = []
    l4 = None

    for lookup in range(MAX_LOOKUPS):
        key_bytes = [byte(position + offset) for offset in offsets]
        key = gen << 40 | state << 32 | sum(value << (8 * index) for index, value in enumerate(key_bytes))
        entry = next((e for e in entries if e.valid and (key ^ e.value) & e.mask == 0), None)
        if entry is None:
            result.cause |= CAUSE_NO_MATCH
            break
        action = entry.action
        selected = key_bytes[action["LEN_SEL"]]
        length = action["LEN_CONST"] + [0, 4 * (selected & 15), 4 * (selected >> 4), 8 * selected][action["LEN_MODE"]]
        end = position + length
        if end > WINDOW - 1:
            result.cause |= CAUSE_WINDOW
        if limit is not None and end > limit:
            result.cause |= CAUSE_SHORT
        if result.cause & (CAUSE_WINDOW | CAUSE_SHORT):
            break

        # Apply the action
        if action["INST_EN"]:
            result.bitmap |= 1 << action["INSTANCE"]
        if action["EXT_EN"]:
            for index in range(min(length, EXT_BYTES)):
                if action["EXT_BASE"] + index < PHV_BYTES:
                    result.phv[action["EXT_BASE"] + index] = byte(position + index)
        if action["PROG_EN"]:
            result.program = action["PROG"]
        if action["L4_MARK"] and l4 is None:
            l4 = (position, action, ip_marks[-1] if ip_marks else None)
        elif action["IP_MARK"]:
            ip_marks.append((position, action["IP_V6"]))
        position = end
        if action["DONE"]:
            break
        if lookup == MAX_LOOKUPS - 1:
            result.cause |= CAUSE_DEPTH
            break
        state = action["NEXT_STATE"]
        offsets = tuple(action[f"NEXT_OFF{index}"] for index in range(4))
    result.offset = position

    # Checksum metadata
    if l4 is not None:
        start, action, ip = l4
        protocol = action["L4_PROTO"]
        field = word(start + action["L4_CSUM_OFF"])
        result.l4_csum = 0xFFFF if field == 0 and protocol != graph_data.PROTO_UDP else field
        total = 0
        if ip is not None:
            ip_start, ipv6 = ip
            first, count = (ip_start + 8, 16) if ipv6 else (ip_start + 12, 4)
            for index in range(count):
                total = ones_add(total, word(first + 2 * index))
        total = ones_add(total, protocol)
        if action["L4_UDP_LEN"]:
            length = word(start + 4)
        elif ip is None:
            length = 0
        else:
            ip_start, ipv6 = ip
            ip_length = word(ip_start + 4) + 40 if ipv6 else word(ip_start + 2)
            length = (ip_length - (start - ip_start)) & 0xFFFF
        total = ones_add(total, length)
        for index in range(start, position, 2):
            if index - start == action["L4_CSUM_OFF"]:
                continue
            low = byte(index + 1) if index + 1 < position else 0
            total = ones_add(total, byte(index) << 8 | low)
        result.l4_sum = total
        if (position - start) % 2:
            result.cause |= CAUSE_ODD
    if tuser and size <= WINDOW_BEATS_BYTES:
        result.cause |= CAUSE_UPSTREAM
    if result.cause:
        result.program = graph_data.PROG_ERROR
    return result


# Checks against scapy's checksum


def checksum_closes(frame, full_frame, expected, sums):
    """True when m, the rest of the L4 bytes and C add up to 0xFFFF, None when it cannot be checked."""
    if sums is None or expected.cause or len(frame) != len(full_frame):
        return None
    field, total, start, kind, length = sums
    if field == 0 and L4_KINDS[kind] == graph_data.PROTO_UDP:
        return None
    end = start + length
    rest = frame[expected.offset:end]
    if len(rest) % 2:
        rest += b"\0"
    for index in range(0, len(rest), 2):
        total = ones_add(total, rest[index] << 8 | rest[index + 1])
    return ones_add(total, field) == 0xFFFF


# Command


def describe_cause(cause):
    names = ["NO_MATCH", "DEPTH", "WINDOW", "SHORT", "ODD", "UPSTREAM"]
    return "+".join(name for bit, name in enumerate(names) if cause >> bit & 1) or "none"


def command_gen(arguments):
    print(f"gen: suite {arguments.suite} into {arguments.out}")
    cases = read_cases(arguments.suite)
    entries = graph_data.build_graph()
    writes = graph_data.apb_writes(entries)
    print(f"gen: {len(cases)} cases, graph of {len(entries)} entries, {len(writes)} APB writes")

    packets, records = [], []
    causes = {}
    closed = 0
    for index, (name, spec, options) in enumerate(cases):
        rng = random.Random(f"{arguments.suite}:{name}")
        try:
            full_frame = build_packet(spec, rng)
            frame = full_frame
            if "cut" in options:
                frame = full_frame[: int(options["cut"])]
            tuser = int(options.get("tuser", "0"))
            expected, sums = expected_from_scapy(frame, full_frame, tuser)
        except Failure as failure:
            raise Failure(f"case {name}: {failure}")

        # Compare with the reference walk of the entries
        model = walk_graph(entries, frame, tuser)
        if model.fields() != expected.fields():
            print(f"  scapy {expected.record(name)[:90]}")
            print(f"  graph {model.record(name)[:90]}")
            raise Failure(f"case {name}: the graph walk disagrees with scapy's dissection")

        closes = checksum_closes(frame, full_frame, expected, sums)
        if closes is False:
            raise Failure(f"case {name}: m, the payload and C do not add up to 0xFFFF")
        closed += closes is True

        packets.append(f"P {name} {tuser} {frame.hex()}")
        records.append(expected.record(name))
        cause_name = describe_cause(expected.cause)
        causes[cause_name] = causes.get(cause_name, 0) + 1
        print(f"gen: {index + 1}/{len(cases)} {name}: {len(frame)} bytes, bitmap {expected.bitmap:08x}, "
              f"prog {expected.program}, P {expected.offset}, C {expected.l4_csum:04x}, "
              f"m {expected.l4_sum:04x}, cause {cause_name}")

    # Write the case directory
    os.makedirs(arguments.out, exist_ok=True)
    with open(os.path.join(arguments.out, "regs.txt"), "w") as handle:
        handle.writelines(f"W {address:03x} {data:08x}\n" for address, data in writes)
    with open(os.path.join(arguments.out, "packets.txt"), "w") as handle:
        handle.writelines(f"{line}\n" for line in packets)
    with open(os.path.join(arguments.out, "expected.txt"), "w") as handle:
        handle.writelines(f"{line}\n" for line in records)

    summary = ", ".join(f"{count} {name}" for name, count in sorted(causes.items()))
    print(f"gen: causes {summary}")
    print(f"gen: {closed} checksums close to 0xFFFF with the payload added")
    print(f"gen: wrote regs.txt, packets.txt and expected.txt, {len(cases)} packets")
    print(f"{len(cases)} passed, 0 failed")


def main():
    parser = argparse.ArgumentParser(description="Gerlach-DPRS parser scapy known answers")
    commands = parser.add_subparsers(dest="command", required=True)
    gen = commands.add_parser("gen", help="write regs.txt, packets.txt and expected.txt")
    gen.add_argument("--suite", required=True, help="case list dv/tests/cases/parser_<suite>.txt")
    gen.add_argument("--out", required=True, help="case directory")
    arguments = parser.parse_args()

    try:
        command_gen(arguments)
    except Failure as failure:
        print(f"FAIL {failure}")
        return 1
    except Exception as error:
        print(f"FAIL {type(error).__name__}: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

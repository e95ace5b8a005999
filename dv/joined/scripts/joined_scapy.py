#!/usr/bin/env python3
# Gerlach-DPRS joined parser and deparser packet flow

import ipaddress
import os
import random
import sys
from collections import namedtuple

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
CASES = os.path.join(REPO, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(REPO, "dv", "parser", "scripts"))
sys.path.insert(0, os.path.join(REPO, "dv", "scripts"))

import gdp_scapy  # noqa: E402
import prs_graph as graph_data  # noqa: E402
import prs_scapy  # noqa: E402
from scapy.all import IP, Ether, raw  # noqa: E402

HEADERS = graph_data.HEADERS
HDR_MAX = 192

# PHV layout that the emit programs follow, moved for the route graph
LAYOUT = dict(HEADERS)

# Deparser registers
REG_CTRL = 0x004
REG_SWAP = 0x00C
REG_COMMIT = 0x040
REG_STAGE_SLOT = 0x100
REG_STAGE_POLICY = 0x180

# Test graph state for WINDOW and ODD
STATE_TEST = 20
ETHERTYPE_TEST = 0x88B5

# Actions whose output needs the deparser to rewrite checksums
IP4_ACTIONS = ("ttl_dec", "ip_rewrite", "vxlan_encap", "vxlan_encap_routed")
UDP_ACTIONS = ("ip_rewrite", "vxlan_encap", "vxlan_encap_routed")
CHAIN_ACTIONS = ("fwd", "ttl_dec", "ip_rewrite", "vlan_push", "vlan_pop", "vlan_push flag",
                 "vlan_pop flag", "shim_push", "vxlan_encap", "vxlan_encap_routed", "vxlan_decap")

# Free PHV bytes for headers that a program pushes, and their bitmap bits that no parse sets.
# Bytes 142 to 145 are TCP's, so a tag goes to byte 82 over TCP, which is free without an
# extension header.
TAG_BASES = (142, 82)
SHIM_BASE = 82
TAG_INSTANCE = 30
SHIM_INSTANCE = 31

# Emit program shape, identity when no policy bit, push or pop is set
Spec = namedtuple("Spec", "ihl ip4a ip4b udp inner_ip inner_l4 lengths pushed pop_outer",
                  defaults=(False, None, False))

# Match-action stage registers
MA_CTRL = 0x004
MA_KEY_SEL = 0x040
MA_GW_MASK = 0x044
MA_GW_VALUE = 0x048
MA_DEFAULT_ACTION = 0x04C
MA_DEFAULT_DATA = 0x050
MA_MATCH_MASK = 0x060
MA_REG_MASK = 0x070
MA_ACT_OP = 0x100
MA_ACT_CONST = 0x104
MA_ACT_META = 0x120
MA_ACT_SET = 0x124
MA_ACT_CLEAR = 0x128
MA_SALU_CTRL = 0x140
MA_SALU_UPDATE = 0x144
MA_SALU_CONST = 0x148
MA_ACT_CMD = 0x160
MA_ROW_KEY = 0x200
MA_ROW_ACTION = 0x210
MA_ROW_DATA = 0x214
MA_ROW_CMD = 0x218

# Route graph, with Ethernet, IPv4 and L4 moved to where the stage reaches whole fields.
# The tunnel headers overlap the moved ones, so a route suite holds no VXLAN packet.
ROUTE_BASES = {"eth": 164, "ipv4": 84, "udp": 144, "tcp": 144}

# Route table, destination to (action, way), and each action's next hop (destination, source)
ROUTES = {
    "198.51.100.7": (1, 0),
    "203.0.113.9": (2, 1),
    "192.0.2.77": (1, 1),
    "198.18.0.1": (2, 0),
}
NEXT_HOPS = {1: ("02:00:00:00:01:01", "02:00:00:00:01:fe"),
             2: ("02:00:00:00:02:02", "02:00:00:00:02:fe")}
MISS_ACTION = 3
ROUTE_SPEC = Spec(5, True, False, None, None, None)

# Stage outcome of a packet in the R lines
KIND_BYPASS = 0
KIND_HIT = 1
KIND_MISS = 2

# ALU and stateful codes
OP_SET = 0
OP_SUB = 2
OP_NONE = 7
NO_CONTAINER = 127
OPND_CONST = 2
OUT_ZERO = 5
UPD_ADD = 2
UPD_INC = 4
UPD_CARRY = 9
ROW_POLY = (0x07, 0x1D)
Case = namedtuple("Case", "name spec action options")


class Failure(Exception):
    pass


ERRORS = (Failure, prs_scapy.Failure, gdp_scapy.Failure)


def identity_spec(ihl=None):
    return Spec(ihl, False, False, None, None, None)


def spec_of_program(program):
    return identity_spec(program + 4 if 1 <= program <= 11 else None)


# Emit programs


def slot_names():
    names = ["eth", "vlan0", "vlan1", "ipv4", "ipv6"]
    names += [f"ext{length}" for length in graph_data.EXT_INSTANCES]
    # TCP sits below UDP, so that no used slot above a named UDP slot overlaps it
    names += ["tcp", "udp", "vxlan", "inner_eth", "inner_vlan", "inner_ipv4", "inner_ipv6",
              "inner_tcp", "inner_udp"]
    return names


def slot_layout(name, spec):
    if name.startswith("tag"):
        return TAG_INSTANCE, int(name[3:]), 4
    if name == "shim":
        return SHIM_INSTANCE, SHIM_BASE, 8
    if name.startswith("ext"):
        length = int(name[3:])
        return graph_data.EXT_INSTANCES[length], LAYOUT["ipv6_ext"].base, length
    header = LAYOUT[name]
    length = 4 * spec.ihl if name == "ipv4" and spec.ihl else header.length
    if name == "ipv4" and not spec.ihl:
        length = 20
    return header.instance, header.base, length


def program_slots(spec):
    """Slots as (name, index, base, length, push, pop) in emit order."""
    names = slot_names()
    if spec.pushed and spec.pushed.startswith("tag"):
        names.insert(names.index("vlan1") + 1, spec.pushed)
    if spec.pushed == "shim":
        names.insert(names.index("udp") + 1, "shim")
    slots = []
    for name in names:
        if spec.udp and name in ("inner_ipv4", "inner_ipv6") and name != spec.inner_ip:
            continue
        if spec.udp and name in ("inner_tcp", "inner_udp") and name != spec.inner_l4:
            continue
        if spec.pushed == "shim" and name in ("vxlan", "inner_eth", "inner_vlan", "inner_ipv4",
                                              "inner_ipv6", "inner_tcp", "inner_udp"):
            continue
        push = name == spec.pushed
        pop = name == "vlan0" and spec.pop_outer
        slots.append((name,) + slot_layout(name, spec) + (push, pop))
    return slots


def emitted(slot, bitmap):
    _, index, _, _, push, pop = slot
    return (bitmap >> index & 1 or push) and not pop


def program_writes(number, spec):
    slots = program_slots(spec)
    where = {slot[0]: s for s, slot in enumerate(slots)}
    writes = []
    for s in range(32):
        if s < len(slots):
            _, index, base, length, push, pop = slots[s]
            value = base | length << 8 | index << 16 | push << 24 | pop << 25
        else:
            value = 1 << 24 | 1 << 25 | 1 << 8
        writes.append((REG_STAGE_SLOT + 4 * s, value))

    # Policy
    policy = 0
    if spec.ip4a:
        policy |= where["ipv4"] | 1 << 5 | spec.lengths << 6
    if spec.ip4b:
        policy |= where["inner_ipv4"] << 8 | 1 << 13
    if spec.udp:
        ph = where["ipv6"] if spec.udp == "v6" else where["ipv4"]
        policy |= where["udp"] << 16 | 1 << 21 | spec.lengths << 22 | ph << 24 | (spec.udp == "v6") << 29
    writes.append((REG_STAGE_POLICY, policy))
    writes.append((REG_COMMIT, number))
    return writes


def emit(spec, phv, bitmap):
    return b"".join(bytes(phv[slot[2]:slot[2] + slot[3]]) for slot in program_slots(spec)
                    if emitted(slot, bitmap))


# Parse graphs


def test_graph():
    """Standard graph behind two entries for WINDOW and ODD, on EtherType 0x88B5.

    The test header is 1 + 8 x its first byte long and is the L4 header, so a small
    first byte ends the parse with ODD and 0x1F or more runs past byte 255.
    """
    value, mask = graph_data.key("eth", 0, graph_data.word(ETHERTYPE_TEST))
    into_test = graph_data.action(None, 14, header="eth")
    into_test["NEXT_STATE"] = STATE_TEST
    entries = [graph_data.Entry("eth test", value, mask, 1, into_test)]
    test = graph_data.action(None, 1, done=True, LEN_SEL=0, LEN_MODE=3, L4_MARK=1, L4_CSUM_OFF=2,
                             L4_PROTO=graph_data.PROTO_TCP)
    entries.append(graph_data.Entry("test header", STATE_TEST << 32, 1 << 40 | 0xFF << 32, 1, test))
    entries += graph_data.build_graph()
    if len(entries) > graph_data.ENTRIES:
        raise Failure(f"test graph has {len(entries)} entries")
    return entries


def route_graph():
    """Standard graph with the Ethernet, IPv4 and L4 extractions moved to ROUTE_BASES."""
    entries = []
    for entry in graph_data.build_graph():
        action = dict(entry.action)
        for name, base in ROUTE_BASES.items():
            header = HEADERS[name]
            if action["EXT_EN"] and action["INSTANCE"] == header.instance and action["EXT_BASE"] == header.base:
                action["EXT_BASE"] = base
        entries.append(entry._replace(action=action))
    return entries


def use_route_layout():
    for name, base in ROUTE_BASES.items():
        LAYOUT[name] = HEADERS[name]._replace(base=base)


def moved_parse_problem(result, reference):
    """Differences between a route graph walk and the standard walk with its headers moved."""
    if result.fields()[:6] != reference.fields()[:6]:
        return "bitmap, program, P, C, m or cause"
    moved = set()
    for name, base in ROUTE_BASES.items():
        header = HEADERS[name]
        moved |= set(range(base, base + header.length)) | set(range(header.base, header.base + header.length))
        if result.bitmap >> header.instance & 1:
            if result.phv[base:base + header.length] != reference.phv[header.base:header.base + header.length]:
                return f"{name} bytes"
    if any(result.phv[b] != reference.phv[b] for b in range(len(result.phv)) if b not in moved):
        return "bytes outside the moved headers"
    return None


def parse(entries, frame, tuser, standard, full_frame=None):
    result = prs_scapy.walk_graph(entries, frame, tuser)
    reference = result
    if standard and LAYOUT != HEADERS:
        reference = prs_scapy.walk_graph(graph_data.build_graph(), frame, tuser)
        problem = moved_parse_problem(result, reference)
        if problem:
            raise Failure(f"the route graph walk differs from the standard one in its {problem}")
    if standard:
        expected, _ = prs_scapy.expected_from_scapy(frame, full_frame or frame, tuser)
        if expected.fields() != reference.fields():
            raise Failure("the graph walk disagrees with scapy's dissection")
    return result


def present(bitmap, name):
    return bitmap >> HEADERS[name].instance & 1


# Match-action model


class Packet:
    def __init__(self, name, frame, tuser, action):
        self.name = name
        self.frame = frame
        self.tuser = tuser
        self.action = action
        self.parse = None
        self.spec = None
        self.keep_program = True
        self.set_bits = 0
        self.clear_bits = 0
        self.edits = []
        self.output = b""
        self.out_tuser = 0
        self.check_tshark = False
        self.stage = (KIND_BYPASS, 0, 0)


def expected_action(frame, action):
    if action == "fwd":
        return frame, False
    return gdp_scapy.apply_action(frame, action)


def rewrite_spec(action, target, parse_result):
    """Program for a rewritten packet, decided from the parse of the expected output."""
    action = action.split()[0]
    bitmap = target.bitmap
    ihl = target.phv[LAYOUT["ipv4"].base] & 15 if present(bitmap, "ipv4") else None
    ip4a = action in IP4_ACTIONS and ihl is not None
    ip4b = action == "vxlan_encap_routed" and bool(present(bitmap, "inner_ipv4"))
    udp = None
    if action in UDP_ACTIONS and present(bitmap, "udp") and parse_result.l4_csum != 0:
        udp = "v4" if ihl is not None else "v6"
    elif action in UDP_ACTIONS and present(bitmap, "udp") and ihl is None:
        raise Failure("a received zero checksum over IPv6 is not a rewrite case")
    inner_ip = next((n for n in ("inner_ipv4", "inner_ipv6") if present(bitmap, n)), None)
    inner_l4 = next((n for n in ("inner_udp", "inner_tcp") if present(bitmap, n)), None)
    if not udp:
        inner_ip = inner_l4 = None
    return Spec(ihl, ip4a, ip4b, udp, inner_ip, inner_l4)


def computed_bytes(spec):
    """PHV bytes that the deparser writes itself and the match-action model leaves alone."""
    skip = set()
    if spec.ip4a:
        skip |= {LAYOUT["ipv4"].base + 10, LAYOUT["ipv4"].base + 11}
    if spec.ip4b:
        skip |= {LAYOUT["inner_ipv4"].base + 10, LAYOUT["inner_ipv4"].base + 11}
    if spec.udp:
        skip |= {LAYOUT["udp"].base + 6, LAYOUT["udp"].base + 7}
    return skip


def plan(packet, entries, standard, full_frame=None):
    """Parse, match-action edits, program and expected output of one packet."""
    packet.parse = parse(entries, packet.frame, packet.tuser, standard, full_frame)
    got = packet.parse
    offset = got.offset

    # Errored packets leave through the error program untouched
    if got.cause:
        if packet.action != "fwd":
            raise Failure(f"action '{packet.action}' on a packet the parser marks in error")
        header = emit(identity_spec(), got.phv, got.bitmap)
        packet.output = header[:HDR_MAX] + packet.frame[offset:]
        packet.out_tuser = int(packet.tuser or len(header) > HDR_MAX)
        return

    output, error = expected_action(packet.frame, packet.action)
    if error:
        raise Failure(f"action '{packet.action}' gives an error packet")
    target = parse(entries, output, 0, standard)
    if target.cause:
        raise Failure("the expected output does not parse cleanly")
    words = packet.action.split()
    if words[0] == "shim_push" or words[-1] == "flag":
        plan_flagged(packet, words, output)
        return
    if packet.action == "fwd":
        spec = spec_of_program(got.program)
    else:
        spec = rewrite_spec(packet.action, target, got)
        packet.keep_program = False
    packet.spec = spec

    # Only what the emitted header and the original payload can build is a case
    header = emit(spec, target.phv, target.bitmap)
    if header != output[:target.offset] or output[target.offset:] != packet.frame[offset:]:
        raise Failure(f"'{packet.action}' is not a header rewrite of this packet")
    if packet.action != "fwd" and len(header) > HDR_MAX:
        raise Failure("rewritten header is longer than 192 bytes")
    packet.output = header[:HDR_MAX] + packet.frame[offset:]
    packet.out_tuser = int(packet.tuser or len(header) > HDR_MAX)
    packet.check_tshark = packet.action != "fwd"

    note_edits(packet, target, spec)


def note_edits(packet, target, spec):
    """Edits against the parser's PHV that turn it into the PHV of the expected output."""
    got = packet.parse
    packet.set_bits = target.bitmap & ~got.bitmap
    packet.clear_bits = got.bitmap & ~target.bitmap
    skip = computed_bytes(spec)
    for _, index, base, length, _, _ in program_slots(spec):
        if not target.bitmap >> index & 1:
            continue
        for address in range(base, base + length):
            if address not in skip and target.phv[address] != got.phv[address]:
                packet.edits.append((address, target.phv[address]))
    packet.edits = sorted(set(packet.edits))


def word_at(phv, address):
    return phv[address] << 8 | phv[address + 1]


def plan_flagged(packet, words, output):
    """Headers pushed and popped by the program's own flags, with lengths grown by the deparser."""
    got = packet.parse
    phv = bytearray(got.phv)
    ihl = phv[LAYOUT["ipv4"].base] & 15 if present(got.bitmap, "ipv4") else None
    tags = present(got.bitmap, "vlan0") + present(got.bitmap, "vlan1")
    type_field = LAYOUT["eth"].base + 12 if tags == 0 else LAYOUT["vlan0"].base + 2

    if words[0] == "shim_push":
        if ihl != 5 or not present(got.bitmap, "udp") or present(got.bitmap, "vxlan"):
            raise Failure("shim_push needs IPv4 without options and plain UDP")
        udp = LAYOUT["udp"].base
        old_port = word_at(phv, udp + 2)
        phv[udp + 2:udp + 4] = gdp_scapy.PORT_SHIM.to_bytes(2, "big")
        phv[SHIM_BASE:SHIM_BASE + 8] = (old_port.to_bytes(2, "big") + (8).to_bytes(2, "big")
                                        + gdp_scapy.SHIM_TAG.to_bytes(4, "big"))
        spec = Spec(ihl, True, False, "v4", None, None, True, "shim")
    elif words[0] == "vlan_push":
        if tags > 1:
            raise Failure("vlan_push by flag needs at most one tag")
        base = TAG_BASES[bool(present(got.bitmap, "tcp") or present(got.bitmap, "inner_tcp"))]
        if base == TAG_BASES[1] and got.bitmap & sum(1 << bit for bit in graph_data.EXT_INSTANCES.values()):
            raise Failure("vlan_push by flag has no free PHV bytes over TCP and an extension header")
        inner_type = word_at(phv, type_field)
        phv[base:base + 4] = (int(words[1]) & 0xFFF).to_bytes(2, "big") + inner_type.to_bytes(2, "big")
        phv[type_field:type_field + 2] = graph_data.ETHERTYPE_VLAN.to_bytes(2, "big")
        spec = Spec(ihl, False, False, None, None, None, False, f"tag{base}")
    elif words[0] == "vlan_pop":
        if tags == 0:
            raise Failure("vlan_pop needs a tag")
        if tags == 1:
            phv[12:14] = phv[type_field:type_field + 2]
        spec = Spec(ihl, False, False, None, None, None, False, None, True)
    else:
        raise Failure(f"no program flag form of '{packet.action}'")
    packet.spec = spec
    packet.keep_program = False
    packet.edits = [(address, phv[address]) for address in range(len(phv)) if phv[address] != got.phv[address]]

    # Emit with the length growth, and compare with scapy's packet outside the checksums
    grown = bytearray(phv)
    if spec.lengths:
        for name in ("ipv4", "udp"):
            field = LAYOUT[name].base + (2 if name == "ipv4" else 4)
            grown[field:field + 2] = ((word_at(grown, field) + 8) & 0xFFFF).to_bytes(2, "big")
    header = bytearray(emit(spec, grown, got.bitmap))
    expected = bytearray(output[:len(header)])
    offset = 0
    for name, index, base, length, push, pop in program_slots(spec):
        if not emitted((name, index, base, length, push, pop), got.bitmap):
            continue
        fields = {"ipv4": (10,), "udp": (6,)}.get(name, ()) if spec.ip4a else ()
        for field in fields:
            header[offset + field:offset + field + 2] = expected[offset + field:offset + field + 2]
        offset += length
    if bytes(header) != bytes(expected) or output[len(header):] != packet.frame[got.offset:]:
        raise Failure(f"'{packet.action}' by program flags does not build scapy's packet")
    packet.output = output
    packet.out_tuser = packet.tuser
    packet.check_tshark = True


def number_programs(packets):
    """Program numbers, identity programs at the graph's numbers and rewrites in free ones."""
    programs = {graph_data.PROG_ERROR: identity_spec()}
    for packet in packets:
        if packet.spec and packet.spec == spec_of_program(packet.parse.program):
            packet.keep_program = True
        if packet.spec and packet.keep_program:
            programs[packet.parse.program] = packet.spec
    free = [n for n in (12, 13, 14) + tuple(range(1, 12)) + (0,) if n not in programs]
    numbers = {spec: n for n, spec in programs.items()}
    for packet in packets:
        if packet.spec and not packet.keep_program and packet.spec not in numbers:
            if not free:
                raise Failure("the suite needs more than 16 emit programs")
            numbers[packet.spec] = free.pop(0)
            programs[numbers[packet.spec]] = packet.spec

    # Fill the rest with identity programs
    for program in range(16):
        programs.setdefault(program, spec_of_program(program))
    return programs, numbers


# Match-action stage


def container(address, width):
    """Number of the container of the given width whose first byte is at address."""
    if width == 8 and 0 <= address < 32:
        return address
    if width == 16 and 32 <= address < 96 and address % 2 == 0:
        return 32 + (address - 32) // 2
    if width == 32 and 96 <= address < 224 and address % 4 == 0:
        return 64 + (address - 96) // 4
    raise Failure(f"no {width}-bit container starts at PHV byte {address}")


def crc(key, width, poly):
    value = 0
    for bit in range(127, -1, -1):
        feedback = (value >> (width - 1) & 1) ^ (key >> bit & 1)
        value = value << 1 & ((1 << width) - 1)
        if feedback:
            value ^= poly
    return value


def check_row_hashes():
    """Compare the row hashes with the vectors that crcmod wrote."""
    count = 0
    with open(os.path.join(CASES, "ma_hash_vectors.txt")) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) < 3:
                continue
            key = int(fields[0], 16)
            for way in (0, 1):
                if crc(key, 8, ROW_POLY[way]) != int(fields[1 + way], 16):
                    raise Failure(f"row hash of way {way} wrong for key {fields[0]}")
            count += 1
    print(f"gen: row hashes agree with {count} vectors")


def mac_word(text, first):
    return int.from_bytes(bytes.fromhex(text.replace(":", ""))[first:first + 4], "big")


def action_writes(number, ops, program):
    """Staging writes and COMMIT of one action word, with both flow counters."""
    ipv4 = ROUTE_BASES["ipv4"]
    writes = []
    for j, (op, byte_en, dest, src_a, const) in enumerate(ops):
        writes.append((MA_ACT_OP + 8 * j, op | byte_en << 4 | dest << 8 | src_a << 16))
        writes.append((MA_ACT_CONST + 8 * j, const))
    meta = 1 << 31 | (program << 4 | 1 if program is not None else 0)
    writes += [(MA_ACT_META, meta), (MA_ACT_SET, 0), (MA_ACT_CLEAR, 0)]

    # Packets in array 0, bytes in array 1 with the carry into hi
    writes += [(MA_SALU_CTRL, 1 | OPND_CONST << 8 | OUT_ZERO << 24), (MA_SALU_UPDATE, UPD_INC),
               (MA_SALU_CONST, 0)]
    length = container(ipv4 + 2, 16)
    writes += [(MA_SALU_CTRL + 16, 1 | length << 16 | OUT_ZERO << 24),
               (MA_SALU_UPDATE + 16, UPD_ADD | UPD_CARRY << 8), (MA_SALU_CONST + 16, 0)]
    writes.append((MA_ACT_CMD, number))
    return writes


def stage_writes(route, route_program):
    """Stage configuration in the shadow bank, then SWAP with ENABLE."""
    writes = []
    if not route:
        # A gateway value outside the mask makes every PHV bypass
        writes += [(MA_GW_MASK, 0), (MA_GW_VALUE, 1)]
        writes.append((MA_CTRL, 3))
        return writes

    eth, ipv4, l4 = ROUTE_BASES["eth"], ROUTE_BASES["ipv4"], ROUTE_BASES["udp"]
    ttl = container(ipv4 + 8, 16)
    key_sel = (container(ipv4 + 12, 32) | container(ipv4 + 16, 32) << 8 | container(l4, 32) << 16
               | ttl << 24)
    ipv4_bit = 1 << HEADERS["ipv4"].instance
    writes += [(MA_KEY_SEL, key_sel), (MA_GW_MASK, ipv4_bit), (MA_GW_VALUE, ipv4_bit),
               (MA_DEFAULT_ACTION, MISS_ACTION), (MA_DEFAULT_DATA, 0)]
    for word, (match, register) in enumerate(((0, 0xFFFFFFFF), (0xFFFFFFFF, 0xFFFFFFFF),
                                              (0, 0xFFFFFFFF), (0, 0xFF))):
        writes += [(MA_MATCH_MASK + 4 * word, match), (MA_REG_MASK + 4 * word, register)]

    # Next hop rewrite and TTL decrement, then the miss action with no rewrite
    for number, (destination, source) in NEXT_HOPS.items():
        addresses = destination + ":" + source
        ops = [(OP_SET, 0xF, container(eth + 4 * j, 32), NO_CONTAINER, mac_word(addresses, 4 * j))
               for j in range(3)]
        ops.append((OP_SUB, 0b10, ttl, ttl, 0x0100))
        writes += action_writes(number, ops, route_program)
    idle = [(OP_NONE, 0, NO_CONTAINER, NO_CONTAINER, 0)] * 4
    writes += action_writes(MISS_ACTION, idle, None)

    # Rows valid in bank 1, the bank that the SWAP makes active
    taken = set()
    for address, (number, way) in ROUTES.items():
        destination = int(ipaddress.IPv4Address(address))
        row = crc(destination << 64, 8, ROW_POLY[way])
        if (way, row) in taken:
            raise Failure(f"route {address} lands on a row already taken")
        taken.add((way, row))
        writes += [(MA_ROW_KEY + 4 * word, value) for word, value in enumerate((0, destination, 0, 0))]
        writes += [(MA_ROW_ACTION, number | 1 << 9), (MA_ROW_DATA, 0), (MA_ROW_CMD, row | way << 8)]
    writes.append((MA_CTRL, 3))
    return writes


def flow_key(layered):
    """Register key of the stage: addresses, ports and protocol."""
    ip = layered[IP]
    l4 = gdp_scapy.first_l4(layered)
    if l4 is None:
        raise Failure("a routed packet needs UDP or TCP for its flow key")
    return (int(ipaddress.IPv4Address(ip.src)) << 96 | int(ipaddress.IPv4Address(ip.dst)) << 64
            | l4.sport << 48 | l4.dport << 32 | ip.proto)


def plan_route(packet, entries, standard, full_frame=None):
    """Plan a packet through the route configuration: hit, miss or bypass."""
    plan(packet, entries, standard, full_frame)
    got = packet.parse
    if got.cause or not present(got.bitmap, "ipv4"):
        return
    layered = Ether(packet.frame)
    key = flow_key(layered)
    length = layered[IP].len
    hop = ROUTES.get(layered[IP].dst)
    if hop is None:
        packet.action = "miss"
        packet.stage = (KIND_MISS, key, length)
        return

    # Next hop addresses and TTL from scapy, the IPv4 checksum from the deparser
    number = hop[0]
    layered.dst, layered.src = NEXT_HOPS[number]
    gdp_scapy.decrement_hops(layered)
    output = raw(Ether(gdp_scapy.rebuild(layered)))
    target = parse(entries, output, 0, standard)
    header = emit(ROUTE_SPEC, target.phv, target.bitmap)
    if target.cause or header != output[:target.offset] or output[target.offset:] != packet.frame[got.offset:]:
        raise Failure("the route program cannot emit this packet, which needs IPv4 without options")
    packet.action = f"route {number}"
    packet.spec = ROUTE_SPEC
    packet.keep_program = False
    packet.output = output
    packet.out_tuser = packet.tuser
    packet.check_tshark = True
    packet.edits = []
    note_edits(packet, target, ROUTE_SPEC)
    packet.stage = (KIND_HIT, key, length)


# Case lists


def read_suite(suite):
    path = os.path.join(CASES, f"joined_{suite}.txt")
    if not os.path.isfile(path):
        raise Failure(f"no case list {path}")
    settings, cases = {}, []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            if "|" not in line:
                key, _, value = line.partition(" ")
                settings[key] = value.strip()
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) > 4:
                raise Failure(f"{path}:{number}: expected name | layers [| action [| options]]")
            action = fields[2] if len(fields) > 2 and fields[2] else "fwd"
            options = dict(item.partition("=")[::2] for item in fields[3].split()) if len(fields) > 3 else {}
            for key in options:
                if key not in ("cut", "tuser", "set"):
                    raise Failure(f"{path}:{number}: unknown option '{key}'")
            cases.append(Case(fields[0], fields[1], action, options))
    names = [case.name for case in cases]
    if len(set(names)) != len(names):
        raise Failure(f"{path}: duplicate case names")
    return settings, cases


def patch(frame, text):
    position, _, data = text.partition(":")
    data = bytes.fromhex(data)
    position = int(position, 0)
    return frame[:position] + data + frame[position + len(data):]


def directed_packets(suite, settings, cases, entries, standard):
    planner = plan_route if settings.get("stage") == "route" else plan
    packets = []
    for index, case in enumerate(cases):
        rng = random.Random(f"joined_{suite}:{case.name}")
        try:
            full_frame = prs_scapy.build_packet(case.spec, rng)
            frame = full_frame
            if "set" in case.options:
                frame = full_frame = patch(frame, case.options["set"])
            if "cut" in case.options:
                frame = full_frame[: int(case.options["cut"])]
            packet = Packet(case.name, frame, int(case.options.get("tuser", "0")), case.action)
            planner(packet, entries, standard and "set" not in case.options, full_frame)
        except ERRORS as failure:
            raise Failure(f"case {case.name}: {failure}")
        packets.append(packet)
        report(index, len(cases), packet)
    return packets, [packet.frame for packet in packets]


def chain_packets(settings, entries):
    for key in ("seed", "steps", "start"):
        if key not in settings:
            raise Failure(f"monte carlo suite has no '{key}' line")
    rng = random.Random(int(settings["seed"]))
    current = prs_scapy.build_packet(settings["start"], rng)
    first = current
    packets = []
    steps = int(settings["steps"])
    for step in range(steps):
        state = gdp_scapy.describe(current)
        names = [name for name in CHAIN_ACTIONS if gdp_scapy.applicable(state, name.split()[0])]
        rng.shuffle(names)

        # Take the first action that the blocks can carry out on this packet
        for name in names + ["fwd"]:
            action = name
            if name == "ip_rewrite":
                addresses = [".".join(str(rng.randrange(1, 255)) for _ in range(4)) for _ in range(2)]
                action = f"ip_rewrite {addresses[0]} {addresses[1]}"
            elif name.startswith("vlan_push"):
                action = name.replace("vlan_push", f"vlan_push {rng.randrange(1, 4095)}")
            elif name.startswith("vxlan_encap"):
                action = f"{name} {rng.randrange(1 << 24)}"
            packet = Packet(f"step{step}", current, 0, action)
            try:
                plan(packet, entries, True)
                break
            except ERRORS:
                continue
        packets.append(packet)
        current = packet.output
        if step % 100 == 99 or step == steps - 1:
            print(f"gen: {step + 1}/{steps} chain steps, last '{packet.action}', {len(current)} bytes")
    return packets, [first]


def report(index, total, packet):
    got = packet.parse
    cause = prs_scapy.describe_cause(got.cause)
    print(f"gen: {index + 1}/{total} {packet.name}: {len(packet.frame)} bytes, '{packet.action}', "
          f"bitmap {got.bitmap:08x}, prog {got.program}, P {got.offset}, cause {cause}, "
          f"{len(packet.edits)} edits, out {len(packet.output)} bytes")


# Case directory


def write_directory(out, packets, inputs, prs_writes, programs, numbers, ma_writes):
    os.makedirs(out, exist_ok=True)
    gdp_scapy.write_pcap(os.path.join(out, "input.pcap"), inputs)
    gdp_scapy.write_pcap(os.path.join(out, "expected.pcap"), [p.output for p in packets])
    with open(os.path.join(out, "actions.txt"), "w") as handle:
        handle.writelines(f"{packet.action}\n" for packet in packets)
    with open(os.path.join(out, "prs_regs.txt"), "w") as handle:
        handle.writelines(f"W {address:03x} {data:08x}\n" for address, data in prs_writes)

    # Deparser programs in the shadow bank, then swap and enable
    with open(os.path.join(out, "dp_regs.txt"), "w") as handle:
        for number in range(16):
            for address, data in program_writes(number, programs[number]):
                handle.write(f"W {address:03x} {data:08x}\n")
        handle.write(f"W {REG_SWAP:03x} 00000001\n")
        handle.write(f"W {REG_CTRL:03x} 00000001\n")
    with open(os.path.join(out, "ma_regs.txt"), "w") as handle:
        handle.writelines(f"W {address:03x} {data:08x}\n" for address, data in ma_writes)

    # Expected parse and match-action work per packet
    with open(os.path.join(out, "packets.txt"), "w") as handle:
        for index, packet in enumerate(packets):
            got = packet.parse
            handle.write(f"E {index} {got.bitmap:08x} {got.program:x} {got.offset:02x} {got.l4_csum:04x} "
                         f"{got.l4_sum:04x} {int(got.cause != 0)} {got.cause:02x} {got.phv.hex()}\n")
            program = 16 if packet.keep_program else numbers[packet.spec]
            edits = "".join(f"{address:02x}{value:02x}" for address, value in packet.edits) or "-"
            handle.write(f"M {index} {packet.tuser} {packet.set_bits:08x} {packet.clear_bits:08x} "
                         f"{program} {len(packet.edits)} {edits}\n")
            kind, key, length = packet.stage
            handle.write(f"R {index} {kind} {key:032x} {length}\n")
    with open(os.path.join(out, "outcome.txt"), "w") as handle:
        for index, packet in enumerate(packets):
            handle.write(f"{index} {len(packet.output)} {packet.out_tuser} {int(packet.check_tshark)} "
                         f"{packet.name}\n")


def command_gen(arguments):
    print(f"gen: suite {arguments.suite} into {arguments.out}")
    settings, cases = read_suite(arguments.suite)
    graph = settings.get("graph", "standard")
    standard = graph in ("standard", "route")
    route = settings.get("stage") == "route"
    if graph == "route":
        use_route_layout()
        entries = route_graph()
    else:
        entries = graph_data.build_graph() if standard else test_graph()
    if route:
        check_row_hashes()
    prs_writes = graph_data.apb_writes(entries)
    print(f"gen: {settings.get('graph', 'standard')} graph of {len(entries)} entries")

    if cases:
        packets, inputs = directed_packets(arguments.suite, settings, cases, entries, standard)
    else:
        packets, inputs = chain_packets(settings, entries)
    programs, numbers = number_programs(packets)
    for spec, number in sorted(numbers.items(), key=lambda item: item[1]):
        print(f"gen: program {number}: {spec}")
    ma_writes = stage_writes(route, numbers.get(ROUTE_SPEC))
    kinds = [packet.stage[0] for packet in packets]
    print(f"gen: stage {'route' if route else 'bypass'}, {kinds.count(KIND_HIT)} hits, "
          f"{kinds.count(KIND_MISS)} misses, {kinds.count(KIND_BYPASS)} bypasses, {len(ma_writes)} writes")
    write_directory(arguments.out, packets, inputs, prs_writes, programs, numbers, ma_writes)
    print(f"gen: wrote {len(packets)} packets, {len(programs)} programs")

    # Check the rewritten expected packets with tshark
    passed = failed = 0
    status = gdp_scapy.tshark_status(os.path.join(arguments.out, "expected.pcap"))
    for index, packet in enumerate(packets):
        problem = gdp_scapy.tshark_problem(status, index + 1, False) if packet.check_tshark else None
        if problem:
            print(f"FAIL {index} {packet.name}: expected packet, {problem}")
            failed += 1
        else:
            passed += 1
    return passed, failed


# Check


def read_outcome(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                rows.append((int(fields[0]), int(fields[1]), int(fields[2]), int(fields[3]), fields[4]))
    return rows


def command_check(arguments):
    directory = arguments.dir
    print(f"check: {directory}")
    expected = gdp_scapy.read_pcap(os.path.join(directory, "expected.pcap"))
    outcome = read_outcome(os.path.join(directory, "outcome.txt"))
    seen = gdp_scapy.read_pcap(os.path.join(directory, "output.pcap"))
    rows = gdp_scapy.read_output_txt(os.path.join(directory, "output.txt"))
    status = gdp_scapy.tshark_status(os.path.join(directory, "output.pcap"))
    expected_status = gdp_scapy.tshark_status(os.path.join(directory, "expected.pcap"))
    passed = 0
    validated = {"ip": 0, "udp": 0}

    # Frame numbers count only packets that produced bytes
    frame_of, failed = gdp_scapy.number_records(rows, seen, len(outcome))

    for index, (_, length, tuser, tshark_needed, name) in enumerate(outcome):
        problems, record = gdp_scapy.output_problems(rows, seen, frame_of, index, expected[index],
                                                     length, tuser)

        # A checksum that tshark finds bad must be bad in the expected packet too
        if record is not None:
            found = status.get(record + 1)
            if found is None:
                problems.append("tshark did not report the frame")
            else:
                bad = gdp_scapy.bad_checksums(found)
                known = gdp_scapy.bad_checksums(expected_status.get(index + 1, {}))
                if tshark_needed and bad or set(bad) - set(known):
                    problems.append(f"tshark reports a bad {', '.join(bad)} checksum")
                for protocol in validated:
                    validated[protocol] += found.get(protocol, []).count("1")
        if problems:
            print(f"FAIL {index} {name}: {'; '.join(problems)}")
            failed += 1
        else:
            passed += 1
        if len(outcome) <= 200 or index % 100 == 99:
            print(f"check: {index + 1}/{len(outcome)} {name}")
    print(f"check: tshark validated {validated['ip']} IPv4 header and {validated['udp']} UDP checksums")
    return passed, failed


def main():
    return gdp_scapy.run_commands("Gerlach-DPRS joined packet flow",
                                  "write the case directory of a suite",
                                  "case list dv/tests/cases/joined_<suite>.txt", command_gen,
                                  command_check, ERRORS, (OSError, ValueError))


if __name__ == "__main__":
    sys.exit(main())

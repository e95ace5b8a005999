"""Gerlach-DPRS parser standard parse graph

Public names:
  HEADERS         header kind -> Header(instance, base, length), the PHV layout
  EXT_INSTANCES   IPv6 extension length -> bitmap bit set by its lookahead
  STATES          state name -> number
  KEY_OFFSETS     state name -> the four key offsets of that state
  START_STATE     first state, START_OFFSETS its key offsets
  PROG_DEFAULT, PROG_ERROR, ipv4_program(ihl)
  Entry           value, mask, valid, action (field name -> value), name
  build_graph(gen=0)          list of Entry, entry e at index e
  apb_writes(graph, gen=0, clear=0)  list of (address, data) in load order
  REGISTERS       register name -> APB byte address
  pack_action(action)         the four STAGE_ACTION words
"""

from collections import namedtuple

Header = namedtuple("Header", "instance base length")

# PHV layout
# Outer IPv4 shares bytes with IPv6 and its extension header, TCP with UDP and
# VXLAN, inner IPv4 with inner IPv6 and inner TCP with inner UDP.
HEADERS = {
    "eth": Header(0, 0, 14),
    "vlan0": Header(1, 14, 4),
    "vlan1": Header(2, 18, 4),
    "ipv4": Header(3, 22, 60),
    "ipv6": Header(4, 22, 40),
    "ipv6_ext": Header(5, 62, 64),
    "udp": Header(6, 126, 8),
    "tcp": Header(7, 126, 20),
    "vxlan": Header(8, 134, 8),
    "inner_eth": Header(16, 146, 14),
    "inner_vlan": Header(17, 160, 4),
    "inner_ipv4": Header(18, 164, 20),
    "inner_ipv6": Header(19, 164, 40),
    "inner_udp": Header(20, 204, 8),
    "inner_tcp": Header(21, 204, 20),
}

# Extension header length -> its own bitmap bit, every length at the ipv6_ext base
EXT_INSTANCES = {8: 9, 16: 10, 24: 11, 32: 12, 40: 13, 48: 14, 56: 15, 64: 22}

PHV_BYTES = 224

STATES = {
    "eth": 1,
    "vlan0": 2,
    "vlan1": 3,
    "ipv4_ihl": 4,
    "ipv4": 5,
    "ipv6": 6,
    "ipv6_ext": 7,
    "udp": 8,
    "tcp": 9,
    "vxlan": 10,
    "inner_eth": 11,
    "inner_vlan": 12,
    "inner_ipv4": 13,
    "inner_ipv6": 14,
    "inner_udp": 15,
    "inner_tcp": 16,
    "ipv6_ext_len": 17,
}

# Key bytes per state: EtherType, IHL/protocol/fragment, next header, port
KEY_OFFSETS = {
    "eth": (12, 13, 0, 0),
    "vlan0": (2, 3, 0, 0),
    "vlan1": (2, 3, 0, 0),
    "ipv4_ihl": (0, 9, 6, 7),
    "ipv4": (0, 9, 6, 7),
    "ipv6": (6, 0, 0, 0),
    "ipv6_ext": (0, 1, 0, 0),
    "udp": (2, 3, 0, 0),
    "tcp": (0, 0, 0, 0),
    "vxlan": (0, 0, 0, 0),
    "inner_eth": (12, 13, 0, 0),
    "inner_vlan": (2, 3, 0, 0),
    "inner_ipv4": (0, 9, 6, 7),
    "inner_ipv6": (6, 0, 0, 0),
    "inner_udp": (0, 0, 0, 0),
    "inner_tcp": (0, 0, 0, 0),
    "ipv6_ext_len": (1, 0, 0, 0),
}

START_STATE = "eth"
START_OFFSETS = KEY_OFFSETS[START_STATE]

PROG_DEFAULT = 0
PROG_ERROR = 15

ETHERTYPE_VLAN = 0x8100
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_IPV6 = 0x86DD
PROTO_TCP = 6
PROTO_UDP = 17
PROTO_HOP_BY_HOP = 0
PROTO_DEST_OPTIONS = 60
PORT_VXLAN = 4789

REGISTERS = {
    "CTRL": 0x004,
    "START": 0x00C,
    "START_OFFSETS": 0x010,
    "PROGS": 0x014,
    "COMMIT": 0x040,
    "STAGE_VALUE0": 0x080,
    "STAGE_VALUE1": 0x084,
    "STAGE_MASK0": 0x088,
    "STAGE_MASK1": 0x08C,
    "STAGE_VALID": 0x090,
    "STAGE_ACTION0": 0x0A0,
    "STAGE_ACTION1": 0x0A4,
    "STAGE_ACTION2": 0x0A8,
    "STAGE_ACTION3": 0x0AC,
}

ENTRIES = 64

ACTION_FIELDS = (
    "NEXT_STATE", "NEXT_OFF0", "NEXT_OFF1", "NEXT_OFF2", "NEXT_OFF3",
    "LEN_CONST", "LEN_SEL", "LEN_MODE", "DONE",
    "INST_EN", "INSTANCE", "EXT_EN", "EXT_BASE", "PROG_EN", "PROG",
    "IP_MARK", "IP_V6", "L4_MARK", "L4_UDP_LEN", "L4_CSUM_OFF", "L4_PROTO",
)


class Entry(namedtuple("Entry", "name value mask valid action")):
    """One TCAM entry, value and mask as 41-bit keys."""


def ipv4_program(ihl):
    return ihl - 4


# Entry construction


def key(state, gen, bytes_=(None, None, None, None)):
    """Value and mask of a key, a byte given as None, an int or (value, mask)."""
    value = (gen << 40) | (STATES[state] << 32)
    mask = (1 << 40) | (0xFF << 32)
    for index, item in enumerate(bytes_):
        if item is None:
            continue
        byte_value, byte_mask = item if isinstance(item, tuple) else (item, 0xFF)
        value |= (byte_value & byte_mask) << (8 * index)
        mask |= byte_mask << (8 * index)
    return value, mask


def word(value):
    return (value >> 8, value & 0xFF)


def action(next_state=None, length=0, done=False, header=None, **fields):
    result = dict.fromkeys(ACTION_FIELDS, 0)
    if next_state is not None and not done:
        result["NEXT_STATE"] = STATES[next_state]
        for index, offset in enumerate(KEY_OFFSETS[next_state]):
            result[f"NEXT_OFF{index}"] = offset
    result["LEN_CONST"] = length
    result["DONE"] = int(done)
    if header is not None:
        result["INST_EN"] = 1
        result["INSTANCE"] = HEADERS[header].instance
        result["EXT_EN"] = 1
        result["EXT_BASE"] = HEADERS[header].base
    result.update(fields)
    return result


def udp_marks():
    return {"L4_MARK": 1, "L4_UDP_LEN": 1, "L4_CSUM_OFF": 6, "L4_PROTO": PROTO_UDP}


def tcp_marks():
    return {"L4_MARK": 1, "L4_CSUM_OFF": 16, "L4_PROTO": PROTO_TCP}


def ethernet_entries(state, header, vlan_state, ipv4_state, ipv6_state, gen):
    """EtherType dispatch at key bytes 0 and 1, unknown types end the parse."""
    length = HEADERS[header].length
    entries = []
    targets = [(ETHERTYPE_VLAN, vlan_state), (ETHERTYPE_IPV4, ipv4_state), (ETHERTYPE_IPV6, ipv6_state)]
    for ethertype, target in targets:
        if target is None:
            continue
        value, mask = key(state, gen, word(ethertype))
        entries.append(Entry(f"{state} {ethertype:04x}", value, mask, 1,
                             action(target, length, header=header)))
    value, mask = key(state, gen)
    entries.append(Entry(f"{state} other", value, mask, 1, action(None, length, done=True, header=header)))
    return entries


def l4_entries(state, header, udp_state, tcp_state, gen, bytes_before=(), extra=None):
    """Protocol dispatch on key byte len(bytes_before), unknown protocols end the parse."""
    extra = extra or {}
    length = extra.pop("length", HEADERS[header].length)
    entries = []
    for protocol, target in ((PROTO_UDP, udp_state), (PROTO_TCP, tcp_state)):
        value, mask = key(state, gen, tuple(bytes_before) + (protocol,) + extra.get("tail", ()))
        fields = {k: v for k, v in extra.items() if k != "tail"}
        entries.append(Entry(f"{state} {protocol}", value, mask, 1,
                             action(target, length, header=header, **fields)))
    value, mask = key(state, gen)
    fields = {k: v for k, v in extra.items() if k != "tail"}
    entries.append(Entry(f"{state} other", value, mask, 1,
                         action(None, length, done=True, header=header, **fields)))
    return entries


def build_graph(gen=0):
    entries = []

    # Ethernet and up to two VLAN tags
    entries += ethernet_entries("eth", "eth", "vlan0", "ipv4_ihl", "ipv6", gen)
    entries += ethernet_entries("vlan0", "vlan0", "vlan1", "ipv4_ihl", "ipv6", gen)
    entries += ethernet_entries("vlan1", "vlan1", None, "ipv4_ihl", "ipv6", gen)

    # IPv4 program per IHL, a lookahead that leaves the position alone
    for ihl in range(5, 16):
        value, mask = key("ipv4_ihl", gen, (0x40 | ihl,))
        entries.append(Entry(f"ipv4_ihl {ihl}", value, mask, 1,
                             action("ipv4", 0, PROG_EN=1, PROG=ipv4_program(ihl))))

    # IPv4 header, length 4 x IHL, L4 only for the first fragment
    ipv4_fields = {"length": 0, "LEN_SEL": 0, "LEN_MODE": 1, "IP_MARK": 1,
                   "tail": ((0x00, 0x1F), 0x00)}
    entries += l4_entries("ipv4", "ipv4", "udp", "tcp", gen, (None,), ipv4_fields)

    # IPv6 and one extension header
    entries += l4_entries("ipv6", "ipv6", "udp", "tcp", gen, (), {"IP_MARK": 1, "IP_V6": 1})[:2]
    for next_header in (PROTO_HOP_BY_HOP, PROTO_DEST_OPTIONS):
        value, mask = key("ipv6", gen, (next_header,))
        entries.append(Entry(f"ipv6 {next_header}", value, mask, 1,
                             action("ipv6_ext_len", 40, header="ipv6", IP_MARK=1, IP_V6=1)))
    value, mask = key("ipv6", gen)
    entries.append(Entry("ipv6 other", value, mask, 1,
                         action(None, 40, done=True, header="ipv6", IP_MARK=1, IP_V6=1)))
    # A lookahead sets the bit of the extension's length, so that every length
    # has its own emit slot. An extension longer than 64 bytes gets no length bit,
    # is parsed whole, and has only its first 64 bytes extracted.
    for length, instance in EXT_INSTANCES.items():
        value, mask = key("ipv6_ext_len", gen, (length // 8 - 1,))
        entries.append(Entry(f"ipv6_ext_len {length}", value, mask, 1,
                             action("ipv6_ext", 0, INST_EN=1, INSTANCE=instance)))
    value, mask = key("ipv6_ext_len", gen)
    entries.append(Entry("ipv6_ext_len other", value, mask, 1, action("ipv6_ext", 0)))
    ext_fields = {"length": 8, "LEN_SEL": 1, "LEN_MODE": 3}
    entries += l4_entries("ipv6_ext", "ipv6_ext", "udp", "tcp", gen, (), ext_fields)

    # UDP, VXLAN on its port, TCP without options
    value, mask = key("udp", gen, word(PORT_VXLAN))
    entries.append(Entry("udp vxlan", value, mask, 1, action("vxlan", 8, header="udp", **udp_marks())))
    value, mask = key("udp", gen)
    entries.append(Entry("udp other", value, mask, 1, action(None, 8, done=True, header="udp", **udp_marks())))
    value, mask = key("tcp", gen)
    entries.append(Entry("tcp", value, mask, 1, action(None, 20, done=True, header="tcp", **tcp_marks())))
    value, mask = key("vxlan", gen)
    entries.append(Entry("vxlan", value, mask, 1, action("inner_eth", 8, header="vxlan")))

    # Inner Ethernet and one inner VLAN tag
    entries += ethernet_entries("inner_eth", "inner_eth", "inner_vlan", "inner_ipv4", "inner_ipv6", gen)
    entries += ethernet_entries("inner_vlan", "inner_vlan", None, "inner_ipv4", "inner_ipv6", gen)

    # Inner IPv4 with IHL 5 only, any other IPv4 travels as payload
    inner_fields = {"IP_MARK": 1, "tail": ((0x00, 0x1F), 0x00)}
    entries += l4_entries("inner_ipv4", "inner_ipv4", "inner_udp", "inner_tcp", gen, (0x45,), inner_fields)[:2]
    value, mask = key("inner_ipv4", gen, (0x45,))
    entries.append(Entry("inner_ipv4 other", value, mask, 1,
                         action(None, 20, done=True, header="inner_ipv4", IP_MARK=1)))
    value, mask = key("inner_ipv4", gen)
    entries.append(Entry("inner_ipv4 options", value, mask, 1, action(None, 0, done=True)))

    # Inner IPv6 and inner L4
    entries += l4_entries("inner_ipv6", "inner_ipv6", "inner_udp", "inner_tcp", gen, (),
                          {"IP_MARK": 1, "IP_V6": 1})
    value, mask = key("inner_udp", gen)
    entries.append(Entry("inner_udp", value, mask, 1,
                         action(None, 8, done=True, header="inner_udp", **udp_marks())))
    value, mask = key("inner_tcp", gen)
    entries.append(Entry("inner_tcp", value, mask, 1,
                         action(None, 20, done=True, header="inner_tcp", **tcp_marks())))

    if len(entries) > ENTRIES:
        raise ValueError(f"graph has {len(entries)} entries, the TCAM holds {ENTRIES}")
    return entries


# Register writes


def pack_action(fields):
    action0 = (fields["NEXT_STATE"] | fields["NEXT_OFF0"] << 8 | fields["NEXT_OFF1"] << 16
               | fields["NEXT_OFF2"] << 24)
    action1 = (fields["NEXT_OFF3"] | fields["LEN_CONST"] << 8 | fields["LEN_SEL"] << 16
               | fields["LEN_MODE"] << 18 | fields["DONE"] << 24)
    action2 = (fields["INSTANCE"] | fields["INST_EN"] << 7 | fields["EXT_BASE"] << 8
               | fields["EXT_EN"] << 16 | fields["PROG"] << 20 | fields["PROG_EN"] << 24)
    action3 = (fields["IP_MARK"] | fields["IP_V6"] << 1 | fields["L4_MARK"] << 8
               | fields["L4_UDP_LEN"] << 9 | fields["L4_CSUM_OFF"] << 16 | fields["L4_PROTO"] << 24)
    return action0, action1, action2, action3


def apb_writes(graph, gen=0, clear=False):
    """APB writes that load graph, START_OFFSETS, START, PROGS and CTRL.ENABLE last.

    With clear set, every entry past the graph is committed invalid as well.
    """
    writes = []
    for number, entry in enumerate(graph):
        actions = pack_action(entry.action)
        writes += [
            (REGISTERS["STAGE_VALUE0"], entry.value & 0xFFFFFFFF),
            (REGISTERS["STAGE_VALUE1"], entry.value >> 32),
            (REGISTERS["STAGE_MASK0"], entry.mask & 0xFFFFFFFF),
            (REGISTERS["STAGE_MASK1"], entry.mask >> 32),
            (REGISTERS["STAGE_VALID"], entry.valid),
            (REGISTERS["STAGE_ACTION0"], actions[0]),
            (REGISTERS["STAGE_ACTION1"], actions[1]),
            (REGISTERS["STAGE_ACTION2"], actions[2]),
            (REGISTERS["STAGE_ACTION3"], actions[3]),
            (REGISTERS["COMMIT"], number),
        ]
    if clear:
        writes.append((REGISTERS["STAGE_VALID"], 0))
        for number in range(len(graph), ENTRIES):
            writes.append((REGISTERS["COMMIT"], number))

    offsets = START_OFFSETS
    writes.append((REGISTERS["START_OFFSETS"],
                   offsets[0] | offsets[1] << 8 | offsets[2] << 16 | offsets[3] << 24))
    writes.append((REGISTERS["START"], STATES[START_STATE] | gen << 8))
    writes.append((REGISTERS["PROGS"], PROG_DEFAULT | PROG_ERROR << 8))
    writes.append((REGISTERS["CTRL"], 1))
    return writes


if __name__ == "__main__":
    graph = build_graph()
    print(f"{len(graph)} entries, {len(apb_writes(graph))} APB writes")
    for number, entry in enumerate(graph):
        print(f"{number:2d} {entry.name:20s} value {entry.value:011x} mask {entry.mask:011x}")

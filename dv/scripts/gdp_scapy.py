#!/usr/bin/env python3
# Gerlach-DPRS scapy packet flow

import argparse
import os
import random
import shutil
import struct
import subprocess
import sys

try:
    from scapy.all import (
        IP,
        TCP,
        UDP,
        Dot1Q,
        Ether,
        IntField,
        IPv6,
        NoPayload,
        Packet,
        Raw,
        RawPcapReader,
        ShortField,
        bind_layers,
        raw,
    )
    from scapy.layers.inet import IPOption_NOP, IPOption_Router_Alert
    from scapy.layers.vxlan import VXLAN
except ImportError as error:
    print(f"scapy cannot be imported: {error}")
    print("0 passed, 1 failed")
    sys.exit(1)

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(REPO, "dv", "tests", "cases")

PORT_VXLAN = 4789
PORT_SHIM = 18244
PORT_SOURCE = 40000
PORT_DESTINATION = 40001

TUN_MAC_DST = "02:47:44:00:00:01"
TUN_MAC_SRC = "02:47:44:00:00:02"
TUN_IP_SRC = "10.0.0.1"
TUN_IP_DST = "10.0.0.2"
TUN_TTL = 64
TUN_UDP_SPORT = 49152
SHIM_TAG = 0x47445348

TSHARK_STATUS_BAD = "0"


class Shim(Packet):
    name = "Shim"
    fields_desc = [
        ShortField("next_port", PORT_DESTINATION),
        ShortField("length", 8),
        IntField("tag", SHIM_TAG),
    ]


bind_layers(UDP, Shim, dport=PORT_SHIM)


class Failure(Exception):
    pass


# Layer walking


def layers(packet):
    layer = packet
    while not isinstance(layer, NoPayload):
        yield layer
        layer = layer.payload


def first_ip(packet):
    for layer in layers(packet):
        if isinstance(layer, (IP, IPv6)):
            return layer
    return None


def first_l4(packet):
    for layer in layers(packet):
        if isinstance(layer, (UDP, TCP)):
            return layer
    return None


def ip_option_bytes(packet):
    ip = first_ip(packet)
    if isinstance(ip, IP):
        return len(raw(ip)) - len(raw(ip.payload)) - 20
    return 0


def describe(frame):
    packet = Ether(frame)
    ip = first_ip(packet)
    l4 = first_l4(packet)
    tags = 0
    for layer in layers(packet.payload):
        if not isinstance(layer, Dot1Q):
            break
        tags += 1
    udp = isinstance(l4, UDP)
    state = {
        "tags": tags,
        "ipv4": isinstance(ip, IP),
        "ipv6": isinstance(ip, IPv6),
        "options": ip_option_bytes(packet),
        "udp": udp,
        "tcp": isinstance(l4, TCP),
        "tunneled": udp and l4.dport == PORT_VXLAN,
        "shim": udp and l4.dport == PORT_SHIM,
        "hops": 0,
    }
    if isinstance(ip, IP):
        state["hops"] = ip.ttl
    elif isinstance(ip, IPv6):
        state["hops"] = ip.hlim
    return state


# Checksum and length rebuild


def rebuild(packet):
    for layer in layers(packet):
        if isinstance(layer, IP):
            del layer.len
            del layer.chksum
        elif isinstance(layer, IPv6):
            del layer.plen
        elif isinstance(layer, UDP):
            # A received zero means no checksum and must stay zero
            del layer.len
            if layer.chksum != 0:
                del layer.chksum
        elif isinstance(layer, TCP):
            del layer.chksum
    return raw(packet)


# Actions applied with scapy


def split_tags(packet):
    tags = []
    rest = packet.payload
    while isinstance(rest, Dot1Q):
        tags.append(rest)
        rest = rest.payload
    return tags, rest


def join_tags(eth, tags, inner_type, rest):
    result = Ether(dst=eth.dst, src=eth.src, type=0x8100 if tags else inner_type)
    for position, tag in enumerate(tags):
        last = position == len(tags) - 1
        result = result / Dot1Q(
            prio=tag.prio, dei=tag.dei, vlan=tag.vlan, type=inner_type if last else 0x8100
        )
    return result / rest.copy()


def decrement_hops(packet):
    ip = first_ip(packet)
    if isinstance(ip, IP):
        ip.ttl -= 1
    else:
        ip.hlim -= 1


def push_shim(packet):
    udp = first_l4(packet)
    body = udp.payload.copy()
    shim = Shim(next_port=udp.dport)
    udp.dport = PORT_SHIM
    udp.remove_payload()
    udp.add_payload(shim / body if not isinstance(body, NoPayload) else shim)


def encapsulate(packet, vni):
    l4 = first_l4(packet)
    received_zero = isinstance(l4, UDP) and l4.chksum == 0
    outer = Ether(dst=TUN_MAC_DST, src=TUN_MAC_SRC)
    outer = outer / IP(src=TUN_IP_SRC, dst=TUN_IP_DST, ttl=TUN_TTL, id=0, flags=0, tos=0)
    outer = outer / UDP(sport=TUN_UDP_SPORT, dport=PORT_VXLAN, chksum=0 if received_zero else None)
    return outer / VXLAN(flags=0x08, vni=vni) / packet


def apply_action(frame, action):
    words = action.split()
    name = words[0]
    packet = Ether(frame)
    error = False

    if name == "fwd":
        pass
    elif name == "ttl_dec":
        decrement_hops(packet)
    elif name == "ip_rewrite":
        ip = first_ip(packet)
        ip.src = words[1]
        ip.dst = words[2]
    elif name in ("vlan_push", "vlan_pop", "vlan_push_shim"):
        if name == "vlan_push_shim":
            push_shim(packet)
        tags, rest = split_tags(packet)
        inner_type = tags[-1].type if tags else packet.type
        if name == "vlan_pop":
            tags = tags[1:]
        else:
            tags.append(Dot1Q(vlan=int(words[1])))
        packet = join_tags(packet, tags, inner_type, rest)
    elif name == "shim_push":
        push_shim(packet)
    elif name == "shim_pop":
        udp = first_l4(packet)
        shim = udp[Shim]
        body = shim.payload.copy()
        udp.dport = shim.next_port
        udp.remove_payload()
        if not isinstance(body, NoPayload):
            udp.add_payload(body)
    elif name in ("vxlan_encap", "vxlan_encap_routed"):
        if name == "vxlan_encap_routed":
            decrement_hops(packet)
        packet = encapsulate(packet, int(words[1]))
    elif name == "vxlan_decap":
        packet = packet[VXLAN].payload.copy()
    elif name in ("udp6_fwd", "udp6_fwd_tunnel"):
        error = name == "udp6_fwd" and first_l4(packet).chksum == 0
    else:
        raise Failure(f"unknown action '{action}'")

    result = Ether(rebuild(packet))
    if error:
        first_l4(result).chksum = 0xFFFF
    return raw(result), error


def applicable(state, name):
    ipv4_plain = state["ipv4"] and state["options"] == 0
    udp_plain = state["udp"] and not state["tunneled"]
    rules = {
        "fwd": True,
        "ttl_dec": state["hops"] > 1,
        "ip_rewrite": ipv4_plain and udp_plain,
        "vlan_push": state["tags"] < 2,
        "vlan_pop": state["tags"] > 0,
        "shim_push": ipv4_plain and udp_plain and not state["shim"],
        "vlan_push_shim": ipv4_plain and udp_plain and not state["shim"] and state["tags"] < 2,
        "shim_pop": ipv4_plain and state["shim"],
        "vxlan_encap": (state["udp"] or state["tcp"]) and not state["tunneled"],
        "vxlan_encap_routed": (state["udp"] or state["tcp"])
        and not state["tunneled"]
        and state["hops"] > 1,
        "vxlan_decap": state["tunneled"],
    }
    return rules[name]


def random_action(rng, state):
    names = [
        "fwd",
        "ttl_dec",
        "ip_rewrite",
        "vlan_push",
        "vlan_pop",
        "shim_push",
        "vlan_push_shim",
        "shim_pop",
        "vxlan_encap",
        "vxlan_encap_routed",
        "vxlan_decap",
    ]
    name = rng.choice([name for name in names if applicable(state, name)])
    if name == "ip_rewrite":
        addresses = [".".join(str(rng.randrange(1, 255)) for _ in range(4)) for _ in range(2)]
        return f"ip_rewrite {addresses[0]} {addresses[1]}"
    if name in ("vlan_push", "vlan_push_shim"):
        return f"{name} {rng.randrange(1, 4095)}"
    if name.startswith("vxlan_encap"):
        return f"{name} {rng.randrange(1 << 24)}"
    return name


# Case files


def parse_token(token):
    name, _, rest = token.partition(":")
    options = {}
    for item in filter(None, rest.split(",")):
        key, _, value = item.partition("=")
        options[key] = value
    return name, options


def ip_options(count):
    if count == 0:
        return []
    if count % 4 or count > 40:
        raise Failure(f"IPv4 option length {count} is not a multiple of 4 up to 40")
    return [IPOption_Router_Alert()] + [IPOption_NOP()] * (count - 4)


def build_spec(spec, rng):
    tokens = [parse_token(token) for token in spec.split()]
    stack = []
    payload = None
    for position, (name, options) in enumerate(tokens):
        following = tokens[position + 1][0] if position + 1 < len(tokens) else None
        if name == "eth":
            stack.append(
                Ether(
                    dst=options.get("dst", "02:00:00:00:00:0b"),
                    src=options.get("src", "02:00:00:00:00:0a"),
                )
            )
        elif name == "vlan":
            stack.append(Dot1Q(vlan=int(options.get("vid", "1")), prio=int(options.get("pcp", "0"))))
        elif name == "ipv4":
            stack.append(
                IP(
                    src=options.get("src", "192.0.2.1"),
                    dst=options.get("dst", "198.51.100.7"),
                    ttl=int(options.get("ttl", "64")),
                    id=int(options.get("id", "4660")),
                    options=ip_options(int(options.get("opts", "0"))),
                )
            )
        elif name == "ipv6":
            stack.append(
                IPv6(
                    src=options.get("src", "2001:db8::1"),
                    dst=options.get("dst", "2001:db8::7"),
                    hlim=int(options.get("hlim", "64")),
                )
            )
        elif name == "udp":
            dport = int(options.get("dport", PORT_DESTINATION))
            if following == "vxlan":
                dport = PORT_VXLAN
            elif following == "shim":
                dport = PORT_SHIM
            chksum = 0 if options.get("csum") == "0" else None
            stack.append(UDP(sport=int(options.get("sport", PORT_SOURCE)), dport=dport, chksum=chksum))
        elif name == "tcp":
            stack.append(
                TCP(
                    sport=int(options.get("sport", PORT_SOURCE)),
                    dport=int(options.get("dport", PORT_DESTINATION)),
                    seq=int(options.get("seq", "1000")),
                    flags="PA",
                )
            )
        elif name == "vxlan":
            stack.append(VXLAN(flags=0x08, vni=int(options.get("vni", "1"))))
        elif name == "shim":
            stack.append(Shim(next_port=int(options.get("next", PORT_DESTINATION))))
        elif name == "payload":
            length = int(options.get("len", "0"))
            payload = (bytes(rng.randrange(256) for _ in range(length)), options.get("tune"))
        else:
            raise Failure(f"unknown layer '{name}' in '{spec}'")

    packet = stack[0]
    for layer in stack[1:]:
        packet = packet / layer
    if payload and payload[0]:
        packet = packet / Raw(payload[0])
    return raw(packet), payload[1] if payload else None


def ones_sum_of(checksum):
    total = ~checksum & 0xFFFF
    return total if total else 0xFFFF


def set_word(frame, position, value):
    data = bytearray(frame)
    data[position] = value >> 8
    data[position + 1] = value & 0xFF
    return bytes(data)


def tune(frame, payload_length, target, action):
    # Choose the first payload word so that a checksum sums to 0xFFFF, the
    # point where the two ones-complement zeros meet
    if payload_length < 2:
        raise Failure("tuning needs a payload of at least 2 bytes")
    position = len(frame) - payload_length
    frame = rebuild_frame(set_word(frame, position, 0))
    if target == "in":
        checksum = first_l4(Ether(frame)).chksum
    elif target == "out":
        checksum = first_l4(Ether(apply_action(frame, action)[0])).chksum
    else:
        raise Failure(f"unknown tune target '{target}'")
    word = ~ones_sum_of(checksum) & 0xFFFF
    return rebuild_frame(set_word(frame, position, word))


def rebuild_frame(frame):
    return rebuild(Ether(frame))


def read_cases(suite):
    path = os.path.join(CASES, f"{suite}.txt")
    if not os.path.isfile(path):
        raise Failure(f"no case list {path}")
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append([field.strip() for field in line.split("|")])
    return entries


def directed_suite(suite):
    inputs, actions, names = [], [], []
    for fields in read_cases(suite):
        if len(fields) != 3:
            raise Failure(f"case line needs name | packet | action: {fields}")
        name, spec, action = fields
        rng = random.Random(f"{suite}:{name}")
        frame, target = build_spec(spec, rng)
        if target:
            payload_length = int(dict(parse_token(t) for t in spec.split())["payload"]["len"])
            frame = tune(frame, payload_length, target, action)
        inputs.append(frame)
        actions.append(action)
        names.append(name)
    return inputs, actions, names


def monte_carlo_suite(suite):
    settings = {}
    for fields in read_cases(suite):
        key, _, value = fields[0].partition(" ")
        settings[key] = value.strip()
    for key in ("seed", "steps", "start"):
        if key not in settings:
            raise Failure(f"{suite}.txt has no '{key}' line")
    rng = random.Random(int(settings["seed"]))
    frame, _ = build_spec(settings["start"], rng)
    actions = []
    current = frame
    for _ in range(int(settings["steps"])):
        action = random_action(rng, describe(current))
        actions.append(action)
        current = apply_action(current, action)[0]
    return [frame], actions, [f"step{i}" for i in range(len(actions))]


def expected_outputs(inputs, actions):
    # One input per action, or one input and a chain of actions
    outputs = []
    if len(inputs) == len(actions):
        for frame, action in zip(inputs, actions):
            outputs.append(apply_action(frame, action))
    elif len(inputs) == 1:
        current = inputs[0]
        for action in actions:
            current, error = apply_action(current, action)
            outputs.append((current, error))
    else:
        raise Failure(f"{len(inputs)} input packets for {len(actions)} actions")
    return outputs


# pcap and tshark


def read_pcap(path):
    if not os.path.isfile(path):
        raise Failure(f"missing {path}")
    reader = RawPcapReader(path)
    if reader.linktype != 1:
        raise Failure(f"{path} has linktype {reader.linktype}, expected 1")
    frames = [bytes(data) for data, _ in reader]
    reader.close()
    return frames


def write_pcap(path, frames):
    # Write the records by hand so timestamps stay fixed and reruns give identical files
    with open(path, "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1))
        for index, frame in enumerate(frames):
            handle.write(struct.pack("<IIII", index, 0, len(frame), len(frame)))
            handle.write(frame)


def tshark_status(path):
    tshark = shutil.which("tshark")
    if not tshark:
        raise Failure("tshark is not installed")
    command = [
        tshark,
        "-r", path,
        "-o", "ip.check_checksum:TRUE",
        "-o", "udp.check_checksum:TRUE",
        "-o", "tcp.check_checksum:TRUE",
        "-T", "fields",
        "-E", "separator=/t",
        "-e", "frame.number",
        "-e", "ip.checksum.status",
        "-e", "udp.checksum.status",
        "-e", "tcp.checksum.status",
    ]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0:
        raise Failure(f"tshark failed: {run.stderr.strip()}")
    status = {}
    for line in run.stdout.splitlines():
        columns = line.split("\t")
        values = {
            protocol: [v for v in column.split(",") if v]
            for protocol, column in zip(("ip", "udp", "tcp"), columns[1:])
        }
        status[int(columns[0])] = values
    return status


def bad_checksums(status):
    return [protocol for protocol, values in status.items() if TSHARK_STATUS_BAD in values]


def tshark_problem(status, number, error):
    """Return what tshark finds wrong with frame number, or None when it is clean."""
    if number not in status:
        return "tshark did not report the frame"
    bad = bad_checksums(status[number])
    if bad and not error:
        return f"tshark reports a bad {', '.join(bad)} checksum"
    return None


# Commands


def command_gen(arguments):
    print(f"gen: suite {arguments.suite} into {arguments.out}")
    if arguments.suite == "monte_carlo":
        inputs, actions, names = monte_carlo_suite(arguments.suite)
    else:
        inputs, actions, names = directed_suite(arguments.suite)
    outputs = expected_outputs(inputs, actions)

    # Write the case directory
    os.makedirs(arguments.out, exist_ok=True)
    write_pcap(os.path.join(arguments.out, "input.pcap"), inputs)
    write_pcap(os.path.join(arguments.out, "expected.pcap"), [frame for frame, _ in outputs])
    with open(os.path.join(arguments.out, "actions.txt"), "w") as handle:
        handle.writelines(f"{action}\n" for action in actions)
    print(f"gen: {len(inputs)} input packets, {len(actions)} actions")

    # Check every expected checksum with tshark
    passed = failed = 0
    status = tshark_status(os.path.join(arguments.out, "expected.pcap"))
    for index, (frame, error) in enumerate(outputs):
        problem = tshark_problem(status, index + 1, error)
        if problem:
            print(f"FAIL {index} {names[index]}: expected packet, {problem}")
            failed += 1
        else:
            passed += 1
        if len(outputs) <= 100 or index % 100 == 99:
            print(f"gen: {index + 1}/{len(outputs)} {names[index]}: {actions[index]}, {len(frame)} bytes")
    return passed, failed


def read_output_txt(path):
    if not os.path.isfile(path):
        raise Failure(f"missing {path}")
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                rows.append(tuple(int(field) for field in fields))
    return rows


def first_difference(seen, expected):
    for position, (left, right) in enumerate(zip(seen, expected)):
        if left != right:
            return position
    return min(len(seen), len(expected))


def number_records(rows, seen, packets):
    """Map the packets that produced bytes to their output.pcap records, and count mismatches."""
    frame_of = {}
    for row in rows:
        if len(row) == 3 and row[1] > 0:
            frame_of[row[0]] = len(frame_of)
    failed = 0
    if len(rows) != packets:
        print(f"FAIL output.txt has {len(rows)} lines for {packets} packets")
        failed += 1
    if len(seen) != len(frame_of):
        print(f"FAIL output.pcap has {len(seen)} records, output.txt lists {len(frame_of)}")
        failed += 1
    return frame_of, failed


def output_problems(rows, seen, frame_of, index, frame, length, tuser):
    """Compare packet index with its output.txt line and output.pcap record.

    Return the problems found and the record number, which is None when there is no record.
    """
    problems = []
    row = rows[index] if index < len(rows) else None
    if row is None or len(row) != 3 or row[0] != index:
        problems.append(f"output.txt line {row}")
    else:
        if row[1] != length:
            problems.append(f"length {row[1]}, expected {length}")
        if row[2] != tuser:
            problems.append(f"tuser {row[2]}, expected {tuser}")
    record = frame_of.get(index)
    if record is None or record >= len(seen):
        problems.append("no output record")
        return problems, None
    output = seen[record]
    if output != frame:
        position = first_difference(output, frame)
        seen_byte = f"{output[position]:02x}" if position < len(output) else "end"
        expected_byte = f"{frame[position]:02x}" if position < len(frame) else "end"
        problems.append(
            f"byte {position} is {seen_byte}, expected {expected_byte} "
            f"({len(output)} bytes seen, {len(frame)} expected)"
        )
    return problems, record


def command_check(arguments):
    directory = arguments.dir
    print(f"check: {directory}")
    inputs = read_pcap(os.path.join(directory, "input.pcap"))
    expected = read_pcap(os.path.join(directory, "expected.pcap"))
    with open(os.path.join(directory, "actions.txt")) as handle:
        actions = [line.strip() for line in handle if line.strip()]
    outputs = expected_outputs(inputs, actions)
    if [frame for frame, _ in outputs] != expected:
        raise Failure("expected.pcap does not match the actions applied to input.pcap")

    seen = read_pcap(os.path.join(directory, "output.pcap"))
    rows = read_output_txt(os.path.join(directory, "output.txt"))
    status = tshark_status(os.path.join(directory, "output.pcap"))
    passed = 0

    # Frame numbers count only packets that produced bytes
    frame_of, failed = number_records(rows, seen, len(actions))

    for index, (frame, error) in enumerate(outputs):
        problems, record = output_problems(rows, seen, frame_of, index, frame, len(frame),
                                           int(error))
        if record is not None:
            problem = tshark_problem(status, record + 1, error)
            if problem:
                problems.append(problem)
        if problems:
            print(f"FAIL {index} ({actions[index]}): {'; '.join(problems)}")
            failed += 1
        else:
            passed += 1
        if len(outputs) <= 100 or index % 100 == 99:
            print(f"check: {index + 1}/{len(outputs)} packets compared")
    return passed, failed


def run_commands(description, gen_help, suite_help, command_gen, command_check,
                 failures=(Failure,), crashes=()):
    """Run the gen or check command of the command line and print its summary line.

    A failure prints its message, a crash its type as well, and either counts as one failed check.
    Return the exit status.
    """
    parser = argparse.ArgumentParser(description=description)
    commands = parser.add_subparsers(dest="command", required=True)
    gen = commands.add_parser("gen", help=gen_help)
    gen.add_argument("--suite", required=True, help=suite_help)
    gen.add_argument("--out", required=True, help="case directory")
    check = commands.add_parser("check", help="compare output.pcap and output.txt with expected")
    check.add_argument("--dir", required=True, help="case directory")
    arguments = parser.parse_args()

    try:
        if arguments.command == "gen":
            passed, failed = command_gen(arguments)
        else:
            passed, failed = command_check(arguments)
    except failures as failure:
        print(f"FAIL {failure}")
        passed, failed = 0, 1
    except crashes as error:
        print(f"FAIL {type(error).__name__}: {error}")
        passed, failed = 0, 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    return run_commands("Gerlach-DPRS scapy packet flow",
                        "write input.pcap, actions.txt and expected.pcap",
                        "case list name in dv/tests/cases", command_gen, command_check)


if __name__ == "__main__":
    sys.exit(main())

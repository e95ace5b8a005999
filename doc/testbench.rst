Gerlach-DPRS testbench
======================

The top-level testbench (``tb_top``) places ``gdp_top`` among behavioural
models of its neighbours. A match-action model turns real Ethernet packets into
PHVs and metadata, a packet buffer offers the original packets on the payload
stream, and a sink takes the output stream. Expected packets for the pcap flow
are built separately with scapy, and tshark validates the checksums of what the
block sends.

Neighbour models
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Model
     - Class
     - Behaviour
   * - Match-action pipeline
     - ``gdp_ma_model``
     - Parses a packet, places its headers in the PHV, applies one action and
       picks the emit program
   * - PHV source
     - ``gdp_phv_driver``
     - Offers one PHV per packet, with random gaps
   * - Packet buffer
     - ``gdp_pkt_buffer``
     - Offers the whole original packet, stalling at random between beats
   * - MAC-side sink
     - ``gdp_sink``
     - Takes output beats under random backpressure and checks the
       AXI4-Stream rules
   * - APB master
     - ``gdp_apb``
     - Loads the programs of the match-action model and reads the counters

The gap, stall and ready rates are set per test. The test ``pcap`` runs with
a 10 % PHV gap, a 10 % buffer stall and the sink ready 70 % of the time. The
test ``monte_carlo`` runs with no PHV gap, a 20 % buffer stall and the sink
ready 70 % of the time.

Match-action model
------------------

``gdp_ma_model`` lives in ``dv/top/gdp_tb_ma_pkg.sv``. Its constructor fills
``progs[16]`` with the emit programs below, and ``build(pkt, action)`` returns a
``gdp_txn`` holding the PHV, the bitmap, the program number, the metadata and
the original packet. The testbench loads ``progs`` over APB before it sends the
first packet.

Parsing
~~~~~~~

The parser reads Ethernet, up to two VLAN tags (TPID 0x8100 or 0x88A8), then
IPv4 or IPv6. IPv4 is taken with up to 12 option bytes. A header with more
options is left unparsed, so it and everything after it travel as payload.
IPv6 extension headers are not parsed, and a fragmented IPv4 packet is not
parsed past IP.

After IP the parser takes UDP or TCP. Only the 20 fixed TCP bytes form the
header, and TCP options stay in the payload. Behind UDP, destination port 4789
starts VXLAN with its inner Ethernet, inner IP (IPv4 without options or IPv6)
and inner UDP or TCP. Destination port 18244 marks the 8-byte shim described
under Actions.

Every parsed header is a valid instance in the bitmap and a contiguous byte
range in the PHV. Bytes of instances that are not valid are filled with
random data, so a stray byte in the output shows up in the comparison. Set
``fill_junk`` to 0 for zero fill.

.. list-table::
   :header-rows: 1
   :widths: 8 26 12 12 42

   * - Bit
     - Instance
     - Base
     - Length
     - Notes
   * - 0
     - Ethernet
     - 0
     - 14
     -
   * - 1
     - VLAN tag 0
     - 14
     - 4
     - Outer tag
   * - 2
     - VLAN tag 1
     - 18
     - 4
     - Inner tag, also the tag that ``vlan_push`` adds
   * - 3
     - IPv4
     - 22
     - 20
     - Fixed header
   * - 4
     - IPv4 options A
     - 42
     - 4
     - Valid for 4 or 12 option bytes
   * - 5
     - IPv4 options B
     - 46
     - 8
     - Valid for 8 or 12 option bytes
   * - 6
     - IPv6
     - 54
     - 40
     -
   * - 7
     - UDP
     - 94
     - 8
     -
   * - 8
     - TCP
     - 102
     - 20
     -
   * - 9
     - Shim
     - 122
     - 8
     -
   * - 10
     - VXLAN
     - 130
     - 8
     -
   * - 11
     - Inner Ethernet
     - 138
     - 14
     -
   * - 12
     - Inner IPv4
     - 152
     - 20
     - Shares bytes with inner IPv6
   * - 13
     - Inner IPv6
     - 152
     - 40
     -
   * - 14
     - Inner UDP
     - 192
     - 8
     - Shares bytes with inner TCP
   * - 15
     - Inner TCP
     - 192
     - 20
     -
   * - 16
     - Tunnel Ethernet
     - 130
     - 14
     - Written by ``vxlan_encap``, shares bytes with the inner stack
   * - 17
     - Tunnel IPv4
     - 144
     - 20
     -
   * - 18
     - Tunnel UDP
     - 164
     - 8
     -
   * - 19
     - Tunnel VXLAN
     - 172
     - 8
     -

The tunnel and inner stacks can share bytes because a packet is never
encapsulated twice, and no program names a UDP slot ahead of the inner stack.
Every program the model loads passes the commit rules and keeps used slots at
or above its UDP slot apart in the PHV.

Metadata
~~~~~~~~

The payload offset P is the end of the last parsed header. C and m are taken
from the outermost L4 header, which is the outer UDP of a VXLAN packet. C is
the received checksum, with a TCP 0x0000 sent as 0xFFFF. m is the covered sum
of the specification, over the pseudo-header of that L4 protocol and the bytes
from the L4 header to P - 1. A packet with no L4 header has C and m at zero.

Emit programs
~~~~~~~~~~~~~

Programs 13 to 15 are left with every slot unused.

.. list-table::
   :header-rows: 1
   :widths: 8 24 38 30

   * - Program
     - Name
     - Slots (push +, pop -)
     - Policy
   * - 0
     - Forward
     - Outer stack, then VXLAN and the inner stack
     - None
   * - 1
     - TTL decrement
     - As program 0
     - IP4A IPv4 CSUM
   * - 2
     - IPv4 rewrite
     - Ethernet, tags, IPv4, UDP, shim
     - IP4A IPv4 CSUM and LEN, UDP CSUM and LEN, PH IPv4
   * - 3
     - VLAN push
     - As program 0, VLAN tag 1 +
     - IP4A IPv4 LEN
   * - 4
     - VLAN pop
     - As program 0, VLAN tag 0 -
     - IP4A IPv4 LEN
   * - 5
     - Shim push
     - As program 2, shim +
     - As program 2
   * - 6
     - VLAN and shim push
     - As program 2, VLAN tag 1 +, shim +
     - As program 2
   * - 7
     - Shim pop
     - As program 2, shim -
     - As program 2
   * - 8
     - VXLAN encapsulation
     - Tunnel Ethernet +, tunnel IPv4 +, tunnel UDP +, tunnel VXLAN +, then
       the outer stack
     - IP4A tunnel IPv4 CSUM, UDP tunnel UDP CSUM, PH tunnel IPv4
   * - 9
     - Routed encapsulation
     - As program 8
     - As program 8, and IP4B IPv4 CSUM
   * - 10
     - VXLAN decapsulation
     - Outer stack -, VXLAN -, inner stack
     - None
   * - 11
     - IPv6 UDP
     - Ethernet, tags, IPv6, UDP, shim
     - UDP CSUM, PH IPv6
   * - 12
     - IPv6 UDP, tunnel
     - As program 11
     - As program 11, and TUNNEL

The outer stack is Ethernet, both tags, IPv4, both option instances, IPv6,
UDP, TCP and the shim, in that slot order. Program 3 names the IPv4 length
so that the tests show that a tag pushed ahead of IPv4 leaves it alone.

Actions
-------

An action is one line of text, a name followed by its arguments. The model
stops the simulation with ``$fatal`` when an action does not apply to the
packet, so a test never sends a PHV that the model cannot stand behind.

.. list-table::
   :header-rows: 1
   :widths: 24 8 36 32

   * - Action
     - Program
     - Fields changed
     - Applies to
   * - ``fwd``
     - 0
     - None
     - Every packet
   * - ``ttl_dec``
     - 1
     - Outer IPv4 TTL or IPv6 hop limit minus one, IPv4 checksum
     - IP with TTL above 1
   * - ``ip_rewrite <src> <dst>``
     - 2
     - IPv4 source and destination, IPv4 and UDP checksums
     - IPv4 without options and UDP, not VXLAN
   * - ``vlan_push <vid>``
     - 3
     - A tag with PCP 0 and the given VID after the existing tags, and the
       Ethernet type or tag type ahead of it set to 0x8100
     - At most one tag
   * - ``vlan_pop``
     - 4
     - Outer tag removed, Ethernet type taken from it
     - At least one tag
   * - ``shim_push``
     - 5
     - Shim after UDP, UDP destination port set to 18244, IPv4 and UDP
       lengths plus 8, both checksums
     - As ``ip_rewrite``, with no shim present
   * - ``vlan_push_shim <vid>``
     - 6
     - Both of the above
     - Both of the above
   * - ``shim_pop``
     - 7
     - Shim removed, UDP destination port restored from it, lengths minus 8,
       both checksums
     - Shim present, IPv4 without options
   * - ``vxlan_encap <vni>``
     - 8
     - Tunnel Ethernet, IPv4, UDP and VXLAN ahead of the packet, tunnel
       lengths written by the model, tunnel IPv4 and UDP checksums by the
       block
     - UDP or TCP, not VXLAN
   * - ``vxlan_encap_routed <vni>``
     - 9
     - As ``vxlan_encap``, and the inner TTL or hop limit minus one with the
       inner IPv4 checksum
     - As ``vxlan_encap``, TTL above 1
   * - ``vxlan_decap``
     - 10
     - Everything up to and including VXLAN removed
     - VXLAN
   * - ``udp6_fwd``
     - 11
     - UDP checksum rebuilt, a received zero sent as 0xFFFF with ``tuser``
     - IPv6 and UDP, not VXLAN
   * - ``udp6_fwd_tunnel``
     - 12
     - UDP checksum rebuilt, a received zero kept
     - As ``udp6_fwd``

The shim holds the original UDP destination port, a length of 8 and the tag
0x47445348. The tunnel headers use MAC 02:47:44:00:00:01 as destination and
02:47:44:00:00:02 as source, IPv4 10.0.0.1 to 10.0.0.2 with TTL 64,
identification 0 and no flags, and UDP source port 49152. The tunnel IPv4
total length is 36 plus the original packet length, and the tunnel UDP length
is 16 plus it.

An IPv4 header with options cannot be named by a program, because the slot
length is fixed at 20. For ``ttl_dec`` and ``vxlan_encap_routed`` on such a
packet the model updates the IPv4 checksum itself and uses program 0 or 8.
The other IPv4 actions refuse options.

A received UDP checksum of zero stays zero through every action except
``udp6_fwd``. After ``vxlan_encap`` of a UDP packet with a zero checksum the
tunnel UDP checksum is also zero, because C is zero and the pseudo-header is
IPv4.

pcap flow
---------

The pcap flow runs real packets through the block and compares the result with
packets that scapy builds on its own. You run it in three steps: the scapy
script writes a case directory, the testbench runs it, and the script checks
the output.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - File
     - Written by
     - Contents
   * - ``input.pcap``
     - ``gen``
     - Original packets, classic pcap, linktype 1
   * - ``actions.txt``
     - ``gen``
     - One action per line
   * - ``expected.pcap``
     - ``gen``
     - One expected output packet per action
   * - ``output.pcap``
     - Testbench
     - One record per output packet with bytes
   * - ``output.txt``
     - Testbench
     - One line ``<index> <length> <tuser>`` per packet accepted

Normally each action applies to the input packet on the same line. The suite
``monte_carlo`` has one input packet and a chain of 1,000 actions, in which
each output packet is the input of the next action.

Expected packets
~~~~~~~~~~~~~~~~

``dv/scripts/gdp_scapy.py`` applies each action with scapy layers, then
deletes every IPv4 length and checksum, IPv6 payload length, UDP length and
checksum, and TCP checksum, and lets scapy compute them again. A UDP checksum
that was received as zero is kept at zero. For ``udp6_fwd`` on a packet with a
zero checksum the expected packet carries 0xFFFF and ``tuser`` is expected set.
Before it writes the case, ``gen`` runs tshark over ``expected.pcap`` and fails
on any bad checksum outside the expected error cases.

``check`` builds the expected packets again from ``input.pcap`` and
``actions.txt`` and makes sure they match ``expected.pcap``. It then compares
``output.pcap`` byte for byte and reports the first differing byte of each
mismatch. It checks that ``output.txt`` has one line per packet with the
expected length and ``tuser``. Finally it runs tshark with IPv4, UDP and TCP
checksum validation on ``output.pcap`` and fails on any status of Bad
(``ip.checksum.status``, ``udp.checksum.status`` and ``tcp.checksum.status``
equal to 0) outside the expected error cases. A missing scapy or tshark is a
failure.

Case lists
~~~~~~~~~~

Case lists are in ``dv/tests/cases``. In a directed list each line holds a
name, a packet and an action, separated by ``|``, and ``#`` starts a comment.
A packet is a list of layers from the outside in, each with optional
``key=value`` settings after a colon.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Layer
     - Settings
     - Default
   * - ``eth``
     - ``dst``, ``src``
     - 02:00:00:00:00:0b from 02:00:00:00:00:0a
   * - ``vlan``
     - ``vid``, ``pcp``
     - VID 1
   * - ``ipv4``
     - ``src``, ``dst``, ``ttl``, ``id``, ``opts`` (option bytes)
     - 192.0.2.1 to 198.51.100.7, TTL 64, no options
   * - ``ipv6``
     - ``src``, ``dst``, ``hlim``
     - 2001:db8::1 to 2001:db8::7, hop limit 64
   * - ``udp``
     - ``sport``, ``dport``, ``csum=0`` for a zero checksum
     - Ports 40000 to 40001
   * - ``tcp``
     - ``sport``, ``dport``, ``seq``
     - Ports 40000 to 40001
   * - ``vxlan``
     - ``vni``
     - VNI 1, the UDP before it gets port 4789
   * - ``shim``
     - ``next``
     - Next port 40001, the UDP before it gets port 18244
   * - ``payload``
     - ``len``, ``tune=in`` or ``tune=out``
     - Empty

Payload bytes are random from a seed made of the suite and case name, so
``gen`` always writes the same files. ``tune`` sets the first payload word so
that a checksum sums to 0xFFFF, where the two ones-complement zeros meet.
``tune=in`` targets the L4 checksum of the input packet (a UDP checksum of
0xFFFF, or a TCP checksum of 0x0000), and ``tune=out`` the outer UDP checksum
of the expected packet, which the block must send as 0xFFFF.

``monte_carlo.txt`` holds a ``seed`` line, a ``steps`` line and a ``start``
line with the first packet. Each step picks at random one of the actions that
apply to the packet the chain has produced so far. Tags, the shim and the
tunnel are bounded to two, one and one, so packet sizes stay bounded.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Suite
     - Contents
   * - ``directed``
     - Known-answer cases for every action, the zero checksum rules, IPv4
       options, VXLAN over IPv4 and IPv6, and an encapsulated header of
       exactly two beats
   * - ``payload_sizes``
     - Five actions with payloads of 0 to 9,174 bytes around beat boundaries,
       including outputs of 1 to 10 beats
   * - ``monte_carlo``
     - One IPv4/UDP packet and 1,000 chained actions

Running the flow
~~~~~~~~~~~~~~~~

You build the testbench once and run it on each case directory.

.. code-block:: sh

   python3 dv/scripts/gdp_scapy.py gen --suite directed --out build/cases/directed
   verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
     --top-module tb_top -f dv/top/tb.f -Mdir build/top --build-jobs 2
   build/top/Vtb_top +TEST=pcap +CASES=build/cases/directed +SEED=1 \
     +verilator+rand+reset+2 +verilator+seed+1
   python3 dv/scripts/gdp_scapy.py check --dir build/cases/directed

Use ``+TEST=monte_carlo`` for the suite ``monte_carlo``. In a test list an
argument ``+CASES=@<suite>`` makes the test runner call ``gen`` before the
simulation and ``check`` after it. Every step ends with a line
``N passed, N failed`` and a non-zero exit status on any failure.

Results
~~~~~~~

These figures are from runs of the flow above with seed 1 for every suite.
``make test`` runs the same three suites with the seeds in
``dv/top/tests.txt`` (1 for ``directed`` and ``monte_carlo``, 2 for
``payload_sizes``), so its ``payload_sizes`` run is not the one below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 30

   * - Suite
     - Packets
     - Testbench
     - ``check``
   * - ``directed``
     - 56
     - 65 passed, 0 failed
     - 56 passed, 0 failed
   * - ``payload_sizes``
     - 107
     - 116 passed, 0 failed
     - 107 passed, 0 failed
   * - ``monte_carlo``
     - 1,000
     - 1008 passed, 0 failed
     - 1000 passed, 0 failed

Joined testbench
----------------

The joined testbench (``tb_joined`` in ``dv/joined/top``) places the parser,
the match-action stage and the deparser in a row. The parser's PHV output is
wired to the stage's PHV input and the stage's PHV output to the deparser's
PHV input. The parser's packet output goes into a packet buffer model, which
offers the beats to the deparser's payload port and takes beats without
waiting for PHVs. Each block has its own APB requester. Packets come from the
MAC model at the parser's input, and the deparser's sink and scoreboard are
those of ``tb_top``.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Model
     - Class
     - Behaviour
   * - MAC
     - ``joined_mac``
     - Offers each frame at the parser's input, with random gaps or at
       100GbE wire pacing
   * - Packet buffer
     - ``joined_buffer``
     - Holds the parser's output beats, 64 deep unless a test sets it, and
       checks them against the frames sent
   * - Stage links
     - ``joined_stage``
     - Checks the parse and the stage's PHV, holds the links for random
       spans and hands each PHV that the deparser takes to its model
   * - Match-action model
     - ``joined_ma``
     - On the model path, applies the expected edits to the parser's PHV and
       offers it to the deparser through ``gdp_phv_driver``
   * - APB requesters
     - ``joined_apb``, ``gdp_apb``
     - Load the parse graph, the emit programs and the stage configuration,
       and read the counters and register arrays

After reset the testbench reads the stage's ID and STATUS, waits for
STATUS.CLEARING to clear, and replays ``prs_regs.txt``, ``dp_regs.txt`` and
``ma_regs.txt`` in that order. The stage's writes go to bank 1, the shadow
bank after reset, and end with CTRL = 0x3, which swaps bank 1 in and sets
ENABLE.

PHV paths
~~~~~~~~~

The stage path is the default. ``+PATH=model`` takes the stage out of the PHV
links and puts the testbench's match-action model between parser and
deparser, as before the stage existed. The model path is kept for the suites
whose edits one stage cannot make: ``rewrite``, ``vxlan`` and
``monte_carlo`` (VXLAN encapsulation alone needs more than four operations).
The ``full_rate`` runs also stay on it, because the parser's buffer figures
assume one cycle of match-action logic.

On the stage path, every suite except the route suites loads a stage
configuration that bypasses every PHV (GW_VALUE 1 with GW_MASK 0), so the
stage must pass each PHV unchanged. The testbench compares the stage's output
with the expected parse plus the edits, bitmap bits and program of the
packet's ``M`` line, and builds the deparser's expected packet from the PHV as
it left the stage. A wrong stage output therefore fails twice, once at the
stage and once in ``check``.

The testbench gates both links for random spans to give the stage input gaps
and output backpressure. A gate is raised only in the cycle after a transfer,
so a PHV that is offered is never withdrawn.

The joined build binds the assertion files of all three blocks, as their own
top-level builds do, so the parser's and the stage's PHV outputs must hold
under backpressure here too. On both paths the testbench also checks that a
PHV offered at the deparser's PHV input stays valid and unchanged until it is
taken.

Route graph
~~~~~~~~~~~

With the standard graph, the Ethernet addresses fill twelve 8-bit containers,
and the IPv4 addresses, total length and L4 ports straddle containers. A
route needs three operations for the addresses and a flow key of addresses,
ports and protocol in four key words, so the route suites use a variant of the
standard graph, the route graph, in which three headers are extracted to other
bases. The emit programs follow the same bases, and the variant has the same
entries, bitmap bits and programs as the standard graph.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - Header
     - Standard base
     - Route base
     - Containers used by the stage
   * - Ethernet
     - 0
     - 164
     - 81, 82 and 83 hold both addresses
   * - IPv4
     - 22
     - 84
     - 59 total length, 62 TTL and protocol, 64 source, 65 destination
   * - UDP, TCP
     - 126
     - 144
     - 76 holds both ports

The moved headers overlap the VXLAN and inner headers, so a route suite holds
no tunnel packet. ``gen`` walks every packet through both graphs and checks
that the parses are the same apart from the moved bytes, and that the
standard walk agrees with scapy.

Route configuration
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Setting
   * - GW_MASK, GW_VALUE
     - The IPv4 bit (bit 3), so IPv6 and non-IP packets bypass
   * - KEY_SEL
     - Containers 64, 65, 76 and 62
   * - MATCH_MASK
     - Key word 1 only, the destination address
   * - REG_MASK
     - Words 0 to 2 whole and the protocol byte of word 3
   * - Action 1 and 2
     - SET containers 81 to 83 from constants (next hop 1 or 2), SUB 0x0100
       from container 62 with BYTE_EN 0b10, PROG the route program
   * - Action 3, DEFAULT_ACTION
     - No operation and no PROG, so a miss keeps the parser's program
   * - Both actions' stateful instructions
     - Array 0 lo INC on the hash index. Array 1 lo ADD of container 59, hi
       CARRY

The route program is the IHL 5 identity program with the IPv4 checksum update,
so a routed packet must have no IPv4 options. Four destinations are committed,
two in way A at their row hashA and two in way B at their row hashB, valid in
bank 1. ``gen`` computes the rows with its own CRC and first checks it against
``dv/tests/cases/ma_hash_vectors.txt``.

scapy builds each routed packet with the next hop addresses and the TTL
decremented, and recomputes its checksums. Each packet's ``R`` line in
``packets.txt`` gives its outcome (0 bypass, 1 hit, 2 miss), its flow key of
source, destination, ports and protocol, and its IPv4 total length. Before
traffic, the testbench writes every array 1 word that a flow uses with lo near
0xFFFFF000, so the byte counts carry into hi. At the end it reads CNT_IN,
CNT_HIT, CNT_MISS, CNT_BYPASS and ERR_STATUS, and reads back over RA_ADDR,
RA_CMD and RA_RDATA every word that a flow uses, plus one unused word of each
array. It computes the expected words from the ``R`` lines with the reference
model's ``hash_reg``, adding up flows that share a word.

Joined tests
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Test
     - Path
     - Traffic and checks
   * - ``identity``, ``errors``, ``multibeat``, ``deadlock``
     - Stage
     - As before, with the stage bypassing every PHV
   * - ``rewrite``, ``vxlan``, ``monte_carlo``, ``full_rate``
     - Model
     - As before
   * - ``full_rate_stage``
     - Stage
     - Wire pacing through a 48-beat buffer. Up to 46 beats wait in it,
       against 37 on the model path, because the stage adds 9 cycles. With
       ``@burst``, 16 minimum-size frames run right ahead of each of two
       9,216-byte frames through a 64-beat buffer, and ``+PEAK=48`` fails
       the run if more than the 48 beats that the parser's specification
       gives for the stage path are ever held (46 were seen)
   * - ``route``
     - Stage
     - 27 packets (17 hits, 6 misses, 4 bypasses) on seeds 1 and 2, with
       MAC gaps, 20 % input spans of up to 40 cycles, 25 % output gaps, the
       sink ready 60 % of the time and long sink holds
   * - ``route_errors``
     - Stage
     - Parse errors with the IPv4 bit set and a routed destination, which
       must bypass the stage unchanged to the error program, between
       clean hits and misses

Gerlach-DPRS parser interface specification
===========================================

The parser takes packets from the MAC on a 512-bit AXI4-Stream, walks a parse
graph held in a 64-entry TCAM over the first 256 bytes of each packet, and
produces one PHV with its metadata per packet on a valid/ready port. The PHV
and metadata have exactly the layout and meaning that the deparser takes on its
PHV port (see the deparser's interface specification, PHV and metadata). Every
packet is also forwarded unchanged on a second 512-bit stream to the packet
buffer.

The block has one clock (``i_clk``, 320 MHz) and one synchronous active-low
reset (``i_rst_n``). The APB port runs on the same clock.

Ports
-----

All inputs are sampled on the rising edge of ``i_clk``. Every output is driven
from a register or from registers through logic. No output depends
combinationally on an input, with one exception: ``i_rst_n`` forces the four
handshake outputs ``o_s_tready``, ``o_m_tvalid``, ``o_phv_valid`` and
``o_pready`` low (see Reset).

Port timing holds at the slow and the fast corner alike. Hold counts from the
rising edge of ``i_clk`` at the block's clock pin: an input must stay stable
until 130 ps after it, and every output stays stable until 130 ps after it.
Setup counts from the edge at the block's flops and assumes that your clock
tree reaches the flops that drive and take the ports at the same time. An
input must be valid 1,250 ps after that edge, and an output is valid 1,875 ps
after it.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_test_enable``
     - in
     - 1
     - Scan test enable. Hold it low in operation and high during scan shift,
       where it forces every internal clock gate open
   * - ``i_s_tvalid``
     - in
     - 1
     - Packet input valid
   * - ``o_s_tready``
     - out
     - 1
     - Packet input ready, driven from a register
   * - ``i_s_tdata``
     - in
     - 512
     - Packet input data, lane j at ``[8*j +: 8]``, lane 0 first on the wire
   * - ``i_s_tkeep``
     - in
     - 64
     - Packet input byte enables
   * - ``i_s_tlast``
     - in
     - 1
     - Last beat of the packet
   * - ``i_s_tuser``
     - in
     - 1
     - Upstream error, looked at on the tlast beat
   * - ``o_m_tvalid``
     - out
     - 1
     - Packet output valid, driven from a register
   * - ``i_m_tready``
     - in
     - 1
     - Packet output ready
   * - ``o_m_tdata``
     - out
     - 512
     - Packet output data, as received
   * - ``o_m_tkeep``
     - out
     - 64
     - Packet output byte enables, as received
   * - ``o_m_tlast``
     - out
     - 1
     - Packet output last beat, as received
   * - ``o_m_tuser``
     - out
     - 1
     - Packet output user bit, as received
   * - ``o_phv_valid``
     - out
     - 1
     - PHV transfer offered, driven from a register
   * - ``i_phv_ready``
     - in
     - 1
     - PHV transfer taken when high together with ``o_phv_valid``
   * - ``o_phv_data``
     - out
     - 1792
     - PHV, byte b at ``o_phv_data[8*b +: 8]``
   * - ``o_phv_bitmap``
     - out
     - 32
     - Header validity bitmap, bit i for header instance i
   * - ``o_phv_prog``
     - out
     - 4
     - Emit program index
   * - ``o_phv_offset``
     - out
     - 8
     - Payload offset P
   * - ``o_phv_l4_csum``
     - out
     - 16
     - Original L4 checksum C
   * - ``o_phv_l4_sum``
     - out
     - 16
     - Covered sum m
   * - ``o_phv_error``
     - out
     - 1
     - The packet has at least one error cause
   * - ``o_phv_cause``
     - out
     - 6
     - Error causes, one bit each as in ERR_STATUS
   * - ``i_psel``
     - in
     - 1
     - APB select
   * - ``i_penable``
     - in
     - 1
     - APB enable
   * - ``i_pwrite``
     - in
     - 1
     - APB write
   * - ``i_paddr``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``i_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``
     - out
     - 1
     - APB ready
   * - ``o_pslverr``
     - out
     - 1
     - APB error, valid with ``o_pready``

The three streams follow the AXI4-Stream handshake. Once a valid is high it
stays high, with its data stable, until the transfer is taken.

Packet path
-----------

Every packet accepted on the input leaves on the packet output with the same
beats, in the same order, with the same ``tdata``, ``tkeep``, ``tlast`` and
``tuser``. The parser does not check or repair anything on this path.

The packet output and the PHV port are independent. A packet's beats can leave
before or after its PHV, and each port keeps packet order, so the n-th PHV
belongs to the n-th packet on the packet output.

The parser can produce a packet's PHV only after the packet's window beats
(its first four beats, or all of them if it has fewer) have been taken on the
packet output, apart from the last of them, which can still be in the output
register. A downstream that waits for a packet's PHV before it takes that
packet's beats therefore deadlocks. You must connect the packet output to a
buffer that takes beats without waiting for PHVs. Joined to the deparser,
which takes no payload beat before its PHV, the buffer must hold the beats
that arrive while a packet's PHV passes through the parser and the
deparser's head. With one cycle of match-action logic between them, a
buffer of 40 beats keeps the parser's input free of stalls at wire pacing
(37 beats were seen in use). With the match-action stage between them,
whose latency is 10 cycles, a buffer of 48 beats does (46 beats were seen in
use by ``joined/top/full_rate_stage`` in ``make test``, and 40 beats stalled
the input in a run of that test with ``+BUFFER=40``, which the test list does
not hold). A 32-beat buffer, the smallest that the joined
tests use, never deadlocks but stalls the input for 6 cycles per 9,216-byte
frame.

The parse
---------

The parser decides each packet from its window, the first 256 bytes. A window
byte past the end of the packet or past byte 255 reads as zero.

Packet length
~~~~~~~~~~~~~

The parser counts the packet's bytes in the window's beats. A beat that is not
the last counts 64 bytes. A last beat counts n bytes, with n the number of
``i_s_tkeep`` bits set, or n = 1 when none is set, and its data lanes 0 to
n - 1 are taken as the packet's bytes whatever the tkeep pattern. The length L
used by the parse is this count when tlast falls within the first four beats.
A packet with more than four beats is longer than the window, and no header
of it can be SHORT.

Lookups
~~~~~~~

A parse keeps a position (the start of the current header, 0 at the start), an
8-bit state and four key offsets. START gives the first state, the first
offsets and the generation bit GEN, sampled once per packet (see Sampling).

Each lookup forms a 41-bit key:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Key bits
     - Contents
   * - [40]
     - GEN of the packet
   * - [39:32]
     - State
   * - [8k+7:8k], k = 0 to 3
     - Key byte k, the window byte at position + offset k (offsets 0 to 63)

The TCAM holds 64 entries, each with a 41-bit value, a 41-bit mask, a valid bit
and an action. Entry e matches when it is valid and ``(key ^ value) & mask`` is
zero. The lowest-numbered matching entry wins and its action describes the
header that starts at the position. When no entry matches, the parse ends with
NO_MATCH.

Actions
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - NEXT_STATE, NEXT_OFF0 to NEXT_OFF3
     - State and key offsets of the next lookup. The offsets count from the
       next header's start
   * - LEN_CONST, LEN_SEL, LEN_MODE
     - Header length in bytes. With b the key byte LEN_SEL of this lookup,
       LEN_MODE 0 gives LEN_CONST, 1 gives LEN_CONST + 4 x ``b[3:0]``, 2 gives
       LEN_CONST + 4 x ``b[7:4]`` and 3 gives LEN_CONST + 8 x b. IPv4 uses mode
       1 on byte 0, TCP mode 2 on byte 12, an IPv6 extension header LEN_CONST
       8 with mode 3 on byte 1. A length of 0 is a lookahead-only step
   * - DONE
     - The parse ends after this header
   * - INST_EN, INSTANCE
     - Set bitmap bit INSTANCE
   * - EXT_EN, EXT_BASE
     - Copy the header's first 64 bytes or fewer into the PHV from byte
       EXT_BASE on
   * - PROG_EN, PROG
     - Set the emit program index
   * - IP_MARK, IP_V6
     - The header is an IPv4 header (IP_V6 clear) or an IPv6 header
       (IP_V6 set) and can supply the pseudo-header
   * - L4_MARK, L4_CSUM_OFF, L4_PROTO, L4_UDP_LEN
     - The header is the L4 header. Its checksum field is the 16-bit word at
       L4_CSUM_OFF from its start, its protocol number is L4_PROTO, and with
       L4_UDP_LEN set its length is its own 16-bit field at offset 4

A lookup whose header is taken applies every field of its action and moves the
position by the length. The next lookup uses NEXT_STATE and NEXT_OFF0 to
NEXT_OFF3 at the new position. The parse ends after a header with DONE, and P
is the position after it.

A header of length len starting at position s is not taken when s + len is
over 255 (WINDOW) or, for a packet of at most four beats, over L (SHORT). Both
causes are set when both hold. A header that is not taken applies no field of
its action (no bitmap bit, extraction, mark, program or DONE), the parse ends,
and P is s.

A packet takes at most 10 lookups. When the 10th header is taken without DONE,
the parse ends with DEPTH and P is the position after it.

PHV and program
~~~~~~~~~~~~~~~

The PHV starts at zero. A taken header with EXT_EN writes its first n bytes,
with n the smaller of len and 64, to PHV bytes EXT_BASE to EXT_BASE + n - 1 in
wire order, and bytes past PHV byte 223 are dropped. Where two extracted
headers overlap, the one taken later wins. The bitmap starts at zero and each
INST_EN sets its bit.

A header longer than 64 bytes is parsed whole and moves the position by its
full length, but only its first 64 bytes reach the PHV, and no cause is set.
The PHV bytes from EXT_BASE + 64 on keep what earlier headers wrote. The
deparser's slots are at most 64 bytes long, so every header that a program
emits is extracted whole.

The program index starts at the default program (PROGS.DEFAULT) and each taken
header with PROG_EN sets it, so the last one wins. A packet with any error
cause leaves with the error program (PROGS.ERROR) instead, so that you can send
it through an emit program that updates nothing.

The graph and the emit programs must agree, because the deparser emits each
header through a slot of fixed length: a program must extract every header
that it emits at the length of that header's slot. For TCP, end the parse after
its fixed 20 bytes so that its options travel behind P as payload. For IPv4
with options, match the IHL nibble in separate entries that send each
supported length to a program with an IPv4 slot of that length.

Checksum metadata
-----------------

C and m are defined by the deparser's specification. The parser takes the
first taken header with L4_MARK as the L4 header, at start l, and the last
taken header with IP_MARK before it as the IP header, at start i. A header
with both marks is the L4 header, and its own IP_MARK does not count. A packet
without an L4 header has C = 0, m = 0 and no ODD.

C is the 16-bit word at l + L4_CSUM_OFF. When it is 0x0000 and L4_PROTO is not
17, C is sent as 0xFFFF.

m is the ones-complement sum, with end-around carry and starting from zero, of:

* the IP source and destination addresses: the words at i + 12 to i + 19 for
  IPv4, at i + 8 to i + 39 for IPv6;
* the word ``0x00 L4_PROTO``;
* the L4 length;
* the window bytes l to P - 1, as 16-bit words aligned to l (byte l is a high
  byte), with the two bytes of the checksum field taken as zero. When P - l is
  odd, the last byte is padded with a zero low byte and the packet has ODD.

The L4 length is the word at l + 4 when L4_UDP_LEN is set. Otherwise it is
the IP header's length less ``l - i`` (modulo 65,536), with the IP length the
word at i + 2 for IPv4 (total length) or the word at i + 4 plus 40 for IPv6.
Without an IP header before the L4 header, the addresses are zero, and the L4
length is zero unless L4_UDP_LEN is set. All words are read from the window,
big-endian, so bytes past 255 or past the packet's end read as zero.

The sum is 0x0000 only when every word is zero, and otherwise lies in 0x0001
to 0xFFFF, whatever the order of the additions.

Errors
------

An error that ends the parse still sends the PHV with what was parsed. Every
packet with a cause has ``o_phv_error`` set, its causes in ``o_phv_cause`` and
the error program. The packet itself is always forwarded unchanged.

.. list-table::
   :header-rows: 1
   :widths: 6 12 44 38

   * - Bit
     - Cause
     - Case
     - P
   * - 0
     - NO_MATCH
     - No valid entry matches the key
     - The position
   * - 1
     - DEPTH
     - The 10th header taken without DONE
     - The byte after the 10th header
   * - 2
     - WINDOW
     - A header would take P past 255 (s + len over 255)
     - The header's start, header not taken
   * - 3
     - SHORT
     - A header would end past the packet's last byte (s + len over L, for
       packets of at most four beats)
     - The header's start, header not taken
   * - 4
     - ODD
     - An L4 header with P - l odd
     - As the parse ended
   * - 5
     - UPSTREAM
     - Within the first four beats: ``i_s_tuser`` on the tlast beat, a beat
       before the last with ``i_s_tkeep`` not all ones, or a last beat whose
       set tkeep bits are not lanes 0 to n - 1 for some n of 1 to 64
     - As the parse ended. The parse runs on the bytes as counted

UPSTREAM looks only at the window's beats, because the PHV can leave before
the packet's last beat arrives. An error on a later beat reaches the deparser
on its payload stream, which marks the packet itself. ODD can come with any
other cause, and UPSTREAM with any other cause.

Timing
------

Pipeline and turns
~~~~~~~~~~~~~~~~~~

A packet's window is complete in the cycle W in which its last window beat
(the fourth beat, or the tlast beat if that comes first) is accepted on the
input. The packet then enters the parse stages at its turn, in cycle T, and
its 10 lookups run at fixed times after T.

Turns come every two cycles while any packet is in the stages, extraction or
checksum, and alternate between X turns and Y turns. A packet takes the first
turn at or after W + 2 that no earlier packet has taken. When no packet is in
the stages, extraction or checksum and none waits for a turn, the turns stop.
The next packet then takes an X turn at W + 2. These figures hold while the
packet output takes every beat in the cycle it is offered. Otherwise the same
rules hold with W + 2 replaced by V, the first cycle in which the packet's last
window beat is offered on the packet output.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Event
     - X turn
     - Y turn
   * - Lookup k compares its key (k = 0 to 9)
     - T + 2 + 2k
     - T + 1 + 2k
   * - Lookup k reads its action
     - T + 3 + 2k
     - T + 2 + 2k
   * - ``o_phv_valid`` rises
     - T + 25
     - T + 25

A packet that finds the block idle (no other packet in the capture, the
stages, extraction, checksum or output buffer from W to W + 2) and the PHV
port ready has ``o_phv_valid`` high in cycle W + 27, whatever its length,
turn and parse. A packet that arrives behind another takes the next turn that
is free, so its figure is W + 27 when its window completes at an even distance
from the one before, and larger by the wait otherwise.

A stall holds the whole parse pipeline, its turns and its compares. A PHV
takes its output buffer entry at the end of cycle T + 23, and its checksum
follows at the end of T + 24. The pipeline holds in every cycle in which a PHV
must take an entry and both entries were taken at the start of the cycle,
whether or not one leaves in that cycle. Every event in the table above moves
later by the cycles held.

Throughput
~~~~~~~~~~

The stages take one packet per turn, one every two cycles (160 million packets
per second). A 100GbE frame and its preamble and gap take at least 84 bytes of
wire time, 2.15 cycles at 320 MHz, so at wire pacing the input never stalls,
for every frame length from 64 to 9,216 bytes, while the packet output and the
PHV port are ready. Packets that arrive faster than one every two cycles, such
as a burst of single-beat packets from a buffer, are held off with
``o_s_tready``.

The input takes one beat per cycle. The capture holds two windows, so the
next packet's window fills while an earlier one waits for its turn. The first
beat of a packet waits while both hold windows that have not had their turns,
and every beat waits while the packet output register is full. So an idle
block, with both outputs ready, takes a burst of single-beat packets at one
per cycle for its first six packets and one every two cycles after that.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Target
   * - Clock
     - 320 MHz, 3.125 ns at the slow corner (WC) of ASAP7
   * - Latency
     - Fixed, at most 28 cycles from W to ``o_phv_valid`` for a packet that
       finds the block idle (27 as specified above)
   * - Throughput
     - One packet every two cycles, no input stall at 100GbE wire pacing for
       every frame length from 64 to 9,216 bytes
   * - Cell area from ``make synth BLOCK=parser``
     - Under 45,000 um2

Register map
------------

Registers are 32 bits wide. The block decodes an access in its setup phase
and drives ``o_prdata``, ``o_pready`` and ``o_pslverr`` from registers in the
access phase. Every access completes in its first access cycle, with
``o_pready`` high, except a COMMIT write with ``i_pstrb[0]`` set, which
completes in its second (see Parse graph entries).

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4750_0001
     - [31:16] block code 0x4750, [15:8] major version, [7:0] minor version
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] ENABLE, accept new packets
   * - 0x008
     - STATUS
     - RO
     - 0x1
     - [0] IDLE, no packet or beat anywhere in the block. [1] DRAIN, a packet
       whose GEN differs from START.GEN is still waiting for or doing
       lookups
   * - 0x00C
     - START
     - RW
     - 0x0
     - [7:0] STATE, [8] GEN. A write also makes START_OFFSETS active
   * - 0x010
     - START_OFFSETS
     - RW
     - 0x0
     - [5:0] OFF0, [13:8] OFF1, [21:16] OFF2, [29:24] OFF3, first key
       offsets, active from the next START write
   * - 0x014
     - PROGS
     - RW
     - 0x0
     - [3:0] DEFAULT, [11:8] ERROR
   * - 0x018
     - ERR_STATUS
     - W1C
     - 0x0
     - Sticky cause bits: [0] NO_MATCH, [1] DEPTH, [2] WINDOW, [3] SHORT,
       [4] ODD, [5] UPSTREAM
   * - 0x020
     - PKT_IN
     - RO
     - 0x0
     - Packets whose first beat was accepted on the input
   * - 0x024
     - PHV_OUT
     - RO
     - 0x0
     - PHVs taken on the PHV port
   * - 0x028
     - ERRORS
     - RO
     - 0x0
     - PHVs taken with ``o_phv_error`` set
   * - 0x02C
     - CNT_CLEAR
     - WO
     - ``-``
     - Write 1 to clear a counter. [0] PKT_IN, [1] PHV_OUT, [2] ERRORS
   * - 0x040
     - COMMIT
     - WO
     - ``-``
     - [5:0] entry number. Writes the staged entry into the TCAM
   * - 0x044
     - READBACK
     - WO
     - ``-``
     - [5:0] entry number. Loads the entry into the staging registers
   * - 0x080
     - STAGE_VALUE0
     - RW
     - 0x0
     - Value key bits [31:0], the four key bytes
   * - 0x084
     - STAGE_VALUE1
     - RW
     - 0x0
     - [7:0] value state, [8] value GEN (key bits [40:32])
   * - 0x088
     - STAGE_MASK0
     - RW
     - 0x0
     - Mask key bits [31:0]
   * - 0x08C
     - STAGE_MASK1
     - RW
     - 0x0
     - [8:0] mask key bits [40:32]
   * - 0x090
     - STAGE_VALID
     - RW
     - 0x0
     - [0] entry valid
   * - 0x0A0
     - STAGE_ACTION0
     - RW
     - 0x0
     - [7:0] NEXT_STATE, [13:8] NEXT_OFF0, [21:16] NEXT_OFF1,
       [29:24] NEXT_OFF2
   * - 0x0A4
     - STAGE_ACTION1
     - RW
     - 0x0
     - [5:0] NEXT_OFF3, [15:8] LEN_CONST, [17:16] LEN_SEL, [19:18] LEN_MODE,
       [24] DONE
   * - 0x0A8
     - STAGE_ACTION2
     - RW
     - 0x0
     - [4:0] INSTANCE, [7] INST_EN, [15:8] EXT_BASE, [16] EXT_EN,
       [23:20] PROG, [24] PROG_EN
   * - 0x0AC
     - STAGE_ACTION3
     - RW
     - 0x0
     - [0] IP_MARK, [1] IP_V6, [8] L4_MARK, [9] L4_UDP_LEN,
       [21:16] L4_CSUM_OFF, [31:24] L4_PROTO

Bits not listed read as zero and ignore writes. The counters are 32 bits wide
and wrap. The C header ``sw/include/gdp_prs_regs.h`` carries the same map.
The ID register reads 0x4750_0001: block code 0x4750 for the parser, major
version 0, minor version 1.

PKT_IN counts at the handshake of a packet's first beat on the input. PHV_OUT
and ERRORS count at the PHV handshake, and ERR_STATUS bits are set there too.

A write honours ``i_pstrb``, and a byte lane with its strobe clear is not
written. The command registers (CNT_CLEAR, COMMIT and READBACK) act only when
``i_pstrb[0]`` is set, and a command write with ``i_pstrb[0]`` clear has no
effect and no error. A START write makes START_OFFSETS active whatever its
strobes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Response
   * - Read of an unmapped address
     - ``o_prdata`` 0, ``o_pslverr`` high
   * - Write to an unmapped address or to an RO register
     - ``o_pslverr`` high, nothing changes
   * - Read of a WO register
     - ``o_prdata`` 0, ``o_pslverr`` low

No other access ends with ``o_pslverr`` high.

Timing of accesses
~~~~~~~~~~~~~~~~~~

A read returns the register as it is in the setup cycle of the transfer. A
write takes effect at the end of the access cycle in which ``o_pready`` is
high. You can start the next setup phase in the cycle after that, and it sees
every effect of the transfer before it.

Parse graph entries
~~~~~~~~~~~~~~~~~~~

To load an entry, you write the staging registers (STAGE_VALUE0 to
STAGE_ACTION3) and then write COMMIT with the entry number. COMMIT takes two
access cycles, with ``o_pready`` low in the first and high in the second,
whatever the PHV port and the parse pipeline do. The entry's value, mask and
valid bit are written at the end of the first access cycle and its action at
the end of the second. A lookup that compares its key in or before the first
access cycle sees the old entry whole, and a lookup that compares later sees
the new entry whole. This holds as well when a stall keeps a lookup between
its compare and its action read while the entry is written.

READBACK loads the entry's value, mask, valid bit and action into the staging
registers at the end of its access cycle, and completes in one access cycle.

Sampling
~~~~~~~~

START (STATE, GEN and the active offsets) and PROGS are sampled for each
packet in its turn cycle T, and every lookup of the packet uses that sample. A
write whose access cycle is T is not seen by that packet.

Changing the graph
~~~~~~~~~~~~~~~~~~

The generation bit lets you change the graph between packets under traffic.
Entries that serve both graphs mask GEN. To change the graph:

#. Commit the new and changed entries, with the other generation in their
   value and GEN in their mask, into free entries.
#. Write START with that generation, and with the new state in STATE and the
   new offsets in START_OFFSETS if they change.
#. Poll STATUS until DRAIN reads zero. No packet of the old generation is then
   waiting for or doing lookups.
#. Remove or reuse the old generation's entries.

A stalled PHV port can hold old packets in the stages for any time, so no
fixed wait can replace step 3.

Enable
~~~~~~

CTRL.ENABLE gates the packet input between packets. While it is clear, the
first beat of a packet is not accepted. Clearing it lets the packet whose first
beat was accepted finish, with all its beats. A first beat accepted in the
access cycle of a CTRL write or in the cycle after it is taken under the old
value.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - Lookup compare and the first access cycle of a COMMIT to its entry
     - The lookup sees the old entry
   * - Lookup action read and the second access cycle of a COMMIT to its
       entry
     - The lookup sees the entry it compared with
   * - Turn and an access cycle of a START, START_OFFSETS or PROGS write
     - The packet samples the old values
   * - First beat of a packet and a CTRL write
     - The old ENABLE applies, also in the next cycle
   * - Counter event and CNT_CLEAR of that counter
     - The counter ends at 1, so no event is lost
   * - ERR_STATUS set and W1C of the same bit
     - The bit ends set
   * - Counter event or ERR_STATUS set in the setup cycle of a CNT_CLEAR or
       W1C write
     - The event comes first and the write clears it
   * - Counter event, ERR_STATUS set or STATUS change in the setup or access
       cycle of a read of that register
     - The read returns the value of the setup cycle. The change shows in the
       next read

Reset
-----

``i_rst_n`` is the reset of the clock domain that the block shares with its
neighbours, so the MAC, the packet buffer, the PHV sink and the APB master
reset in the same cycles. While it is low, ``o_s_tready``, ``o_m_tvalid``,
``o_phv_valid`` and ``o_pready`` are low and no port accepts a transfer.
Packets in flight are discarded. Reset clears every entry's valid bit, CTRL,
START, START_OFFSETS and the active offsets, PROGS, the staging registers, the
counters and ERR_STATUS. The entries' values, masks and actions keep their
contents.

In the first cycle after ``i_rst_n`` rises you can start an APB access and
offer a packet beat. The packet waits until CTRL.ENABLE is set.

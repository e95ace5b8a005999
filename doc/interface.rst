Gerlach-DPRS interface specification
====================================

Gerlach-DPRS rebuilds each packet from its packet header vector (PHV) and the
original packet. For every PHV you hand it, the block runs one of 16 emit
programs, gathers the selected headers from the PHV, rewrites the IPv4 and UDP
lengths and checksums that the program names, and appends the original packet
from its payload offset on. The result leaves on a 512-bit AXI4-Stream.

The block has one clock (``i_clk``, 320 MHz) and one synchronous active-low
reset (``i_rst_n``). The APB port runs on the same clock.

Ports
-----

All inputs are sampled on the rising edge of ``i_clk``. Every output is driven
from a register or from registers through logic. No output depends
combinationally on an input, with one exception: ``i_rst_n`` forces the four
handshake outputs low (see Reset).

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
   * - ``i_phv_valid``
     - in
     - 1
     - PHV transfer offered
   * - ``o_phv_ready``
     - out
     - 1
     - PHV transfer accepted when high together with ``i_phv_valid``
   * - ``i_phv_data``
     - in
     - 1792
     - PHV, byte b at ``i_phv_data[8*b +: 8]``
   * - ``i_phv_bitmap``
     - in
     - 32
     - Header validity bitmap, bit i for header instance i
   * - ``i_phv_prog``
     - in
     - 4
     - Emit program index
   * - ``i_phv_offset``
     - in
     - 8
     - Payload offset P, the first byte of the original packet that follows the
       emitted header
   * - ``i_phv_l4_csum``
     - in
     - 16
     - Original L4 checksum C
   * - ``i_phv_l4_sum``
     - in
     - 16
     - Covered sum m of the original packet
   * - ``i_s_tvalid``
     - in
     - 1
     - Payload stream valid
   * - ``o_s_tready``
     - out
     - 1
     - Payload stream ready, driven from a register
   * - ``i_s_tdata``
     - in
     - 512
     - Payload data, lane j at ``[8*j +: 8]``, lane 0 first on the wire
   * - ``i_s_tkeep``
     - in
     - 64
     - Payload byte enables
   * - ``i_s_tlast``
     - in
     - 1
     - Last beat of the original packet
   * - ``i_s_tuser``
     - in
     - 1
     - Upstream error, looked at on the tlast beat only
   * - ``o_m_tvalid``
     - out
     - 1
     - Output stream valid, driven from a register
   * - ``i_m_tready``
     - in
     - 1
     - Output stream ready
   * - ``o_m_tdata``
     - out
     - 512
     - Output data, lane 0 first on the wire
   * - ``o_m_tkeep``
     - out
     - 64
     - Output byte enables, all ones on every beat but the last
   * - ``o_m_tlast``
     - out
     - 1
     - Last beat of the output packet
   * - ``o_m_tuser``
     - out
     - 1
     - Error, set on the tlast beat of a packet with any error cause, low on
       every other beat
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

Both streams and the PHV port follow the AXI4-Stream handshake.
``o_phv_ready`` depends only on state inside the block.

PHV and metadata
----------------

The PHV holds 32 8-bit, 32 16-bit and 32 32-bit containers, 224 bytes in all.
Bytes 0 to 31 are the 8-bit containers, bytes 32 to 95 the 16-bit containers
and bytes 96 to 223 the 32-bit containers. The first byte of a container is its
most significant byte, so a header that occupies a contiguous byte range of the
PHV reads out in wire order. PHV word w is bytes 2w and 2w+1, with byte 2w as
its high byte.

Every PHV is paired with exactly one payload packet. Pairs are made in order,
and the n-th PHV accepted belongs to the n-th packet on the payload stream. The
payload packet is the whole original packet, from its first byte, and the block
uses its bytes from P on. The block takes no payload beat of a packet before
it has accepted that packet's PHV.

The metadata carries two checksum values that the parser computes over the
original packet.

* C (``i_phv_l4_csum``) is the L4 checksum field as received. For a UDP packet
  the value 0x0000 means that the sender computed no checksum. For any other
  L4 protocol the parser must send a received 0x0000 as 0xFFFF, because the
  two are the same ones-complement value and only UDP gives 0x0000 a meaning.
* m (``i_phv_l4_sum``) is the 16-bit ones-complement sum, with end-around
  carry, of the L4 pseudo-header and of the original packet from the first
  byte of its L4 header up to byte P - 1, taken as 16-bit words aligned to the
  start of the L4 header, with the L4 checksum field taken as zero. The
  pseudo-header is the one of the packet's own L4 protocol: the IPv4 source
  and destination addresses (or the IPv6 ones), the protocol number of that L4
  header (17 for UDP, 6 for TCP) and the L4 length (the UDP length field for
  UDP, the IP payload length otherwise). The covered length from the L4
  header to P must be even.

C and m matter only to packets whose program updates the UDP checksum.

Emit programs
-------------

A program has 32 slots and a policy. Slot s describes one header that the
program may emit. Its fields are a validity index (one of the 32 bitmap bits),
a push flag, a pop flag, a PHV base byte and a length of 1 to 64 bytes. A slot
with both push and pop set is unused. For a packet with bitmap ``v``:

* Slot s is emitted when ``(v[index] | push) & ~pop``.
* Slot s is pushed when ``push & ~pop & ~v[index]``, that is emitted only
  because of its push flag.
* Slot s is popped when ``pop & ~push & v[index]``, that is valid in the
  bitmap and removed by the program.

Emitted slots are concatenated in slot order and form the emitted header. Let
``len(s)`` be the length of slot s. The header offset of an emitted slot is the
sum of the lengths of the emitted slots before it, and the total header length
H is the sum over every emitted slot. Header byte g, with ``offset(s) <= g <
offset(s) + len(s)``, is PHV byte ``base(s) + g - offset(s)`` after the field
updates below.

When H exceeds 192 bytes, only the first 192 bytes are emitted and the packet
is marked in error (cause HDR_OVER). When the program's valid bit is clear in
the bank the packet uses, no slot is emitted (H = 0), no field is updated, and
the packet is marked in error (cause NO_PROG).

The policy names up to four slots.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Policy field
     - Meaning
   * - IP4A_SLOT, IP4A_CSUM, IP4A_LEN
     - First IPv4 slot. CSUM recomputes its header checksum. LEN adjusts its
       total length. The slot is named when either bit is set
   * - IP4B_SLOT, IP4B_CSUM, IP4B_LEN
     - Second IPv4 slot, with the same bits, for an inner or outer header
   * - UDP_SLOT, UDP_CSUM, UDP_LEN
     - UDP slot. CSUM updates its checksum, LEN adjusts its length. Named when
       either bit is set
   * - PH_SLOT, PH_IPV6
     - IP slot that supplies the pseudo-header addresses for the UDP checksum,
       IPv4 when PH_IPV6 is clear and IPv6 when set. Used when UDP_CSUM is set
   * - TUNNEL
     - Allows a received UDP checksum of zero over IPv6

Commit rules
~~~~~~~~~~~~

COMMIT checks the staged program against the rules below and writes it only
when all of them hold. Unused slots are exempt from every rule.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Condition
   * - R1
     - Every used slot has LEN from 1 to 64 and BASE + LEN at most 224
   * - R2
     - A named IPv4 slot is used, has an even BASE and a LEN of 20 to 60 in
       steps of 4
   * - R3
     - A named UDP slot is used and has a LEN of at least 8. The UDP slot and
       every used slot numbered above it have an even BASE and an even LEN
   * - R4
     - With UDP_CSUM set, the PH slot is used, has an even BASE, and has a LEN of
       at least 40 when PH_IPV6 is set or at least 20 when it is clear
   * - R5
     - Named slots are distinct: IP4A and IP4B differ when both are named, and
       neither is the UDP slot when UDP is named

Two rules are yours to keep and are not checked. Used slots at or above the
UDP slot must not overlap one another in the PHV. The slots that the policy
names must not overlap one another either, so that no word the block rewrites
lies inside another named slot or inside the pseudo-header addresses, except
that the PH slot may be one of the named IPv4 slots.

Field updates
-------------

Each update applies only when the slots it names are emitted in the packet.
Updates are computed over every emitted slot, including bytes that the
192-byte header cut leaves out.
All positions below are PHV byte addresses, with b the BASE of the slot
concerned, and every field is big-endian.

Growth
~~~~~~

The growth behind slot s is the sum of ``len(t)`` over the pushed slots t > s,
minus the sum of ``len(t)`` over the popped slots t > s. Slots before s never
count, so a tag pushed ahead of an IPv4 header leaves its total length alone,
and a shim pushed after the UDP header adds to both the IPv4 and the UDP
length. Headers that the match-action stage validates or invalidates itself
are its own business. It writes the lengths of an outer header it builds.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Field
     - Position
     - New value
   * - IPv4 total length
     - b+2, b+3
     - old + growth behind the slot, when the slot's LEN bit is set
   * - IPv4 header checksum
     - b+10, b+11
     - When the slot's CSUM bit is set, the ones-complement of the sum of the
       slot's ``len/2`` words, with the new total length and with the checksum
       word taken as zero
   * - UDP length
     - b+4, b+5
     - old + growth behind the UDP slot, when UDP_LEN is set
   * - UDP checksum
     - b+6, b+7
     - When UDP_CSUM is set and both the UDP and PH slots are emitted, the rule
       below

The sum of old and growth is taken modulo 65,536. When the exact result lies
outside 0 to 65,535, the field keeps the wrapped value and the packet is marked
in error (cause LEN_WRAP).

UDP checksum
~~~~~~~~~~~~

The block never reads the payload. It updates the checksum from C and m by the
incremental rule of RFC 1624 (section 3, equation 3):

``new = ~(~C + ~m + m')``

with ``+`` the ones-complement sum and m' the covered sum of the emitted
packet. m' is the ones-complement sum of:

* The pseudo-header. It is the words at b+12 to b+19 of the PH slot for IPv4
  or at b+8 to b+39 for IPv6, the protocol value 17 and the UDP length as
  emitted.
* Every word of every emitted slot numbered at or above the UDP slot, as
  emitted (after the block's own length and checksum writes), with the UDP
  checksum word taken as zero.

The zero rules then apply in order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Checksum sent
   * - C = 0x0000, PH_IPV6 clear
     - 0x0000, the received zero stays
   * - C = 0x0000, PH_IPV6 set, TUNNEL set
     - 0x0000
   * - C = 0x0000, PH_IPV6 set, TUNNEL clear
     - 0xFFFF, and the packet is marked in error (cause UDP_ZERO)
   * - C not zero, computed value 0x0000
     - 0xFFFF
   * - C not zero, any other computed value
     - The computed value

So no UDP checksum field leaves as 0x0000 unless zero was received and
allowed. When an IPv4 slot named by the policy is numbered above the UDP slot,
its new length and checksum are the values that enter m'.

Output packet
-------------

The output packet is the emitted header (at most 192 bytes) followed by bytes
P onward of the original packet, so its length is ``min(H, 192) + L - P`` for
an input packet of L bytes with L at least P. Beat k carries output bytes 64k
to 64k + 63, lane j holding byte 64k + j. Every beat but the last is full. The
last beat has ``o_m_tkeep`` set on lanes 0 to n - 1 for its n bytes, and lanes
with ``o_m_tkeep`` low carry unspecified data, held stable with the rest of the
beat while it waits. No two packets share a beat, so
a packet of length N takes exactly ``ceil(N/64)`` beats.

Errors
~~~~~~

An error sets ``o_m_tuser`` on the packet's tlast beat, sets the cause bit in
ERR_STATUS and increments ERRORS once per packet, whatever the number of
causes.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Cause
     - Case
     - Result
   * - HDR_OVER
     - H over 192 bytes
     - Header cut at 192 bytes, payload follows
   * - RUNT
     - Input packet shorter than P (L < P)
     - Header only. An input of exactly P bytes has an empty payload and no
       error
   * - UDP_ZERO
     - Received UDP checksum zero over IPv6 without TUNNEL
     - Checksum sent as 0xFFFF
   * - LEN_WRAP
     - Adjusted length outside 0 to 65,535
     - Field wraps
   * - IN_ERR
     - ``i_s_tuser`` set on the input tlast beat
     - Packet passes
   * - TKEEP
     - A non-last input beat with ``i_s_tkeep`` not all ones, or a last input
       beat whose set bits are not lanes 0 to n - 1 for some n of 1 to 64
     - Packet passes. A non-last beat is taken as 64 bytes. A last beat is
       taken as lanes 0 to n - 1, with n the number of ``i_s_tkeep`` bits set,
       or n = 1 when none is set
   * - TRUNC
     - Output longer than MAX_LEN bytes
     - Cut after MAX_LEN bytes, the beat holding byte MAX_LEN - 1 carries
       tlast, and the rest of the input packet is read and dropped
   * - NO_PROG
     - Program not valid in the bank the packet uses
     - Emitted with no header

A truncated packet reports TRUNC and the causes known from its PHV (HDR_OVER,
UDP_ZERO, LEN_WRAP, NO_PROG). The input stream causes (RUNT, IN_ERR, TKEEP) of
a truncated packet are not reported.

A packet whose output length is zero sends no beat. It increments DROPS and is
not counted in PKT_OUT. When it has a cause (for example NO_PROG, or RUNT with
H = 0), the cause bits are set and ERRORS is incremented, although no beat
carries ``o_m_tuser``.

Timing
------

Latency
~~~~~~~

A PHV accepted in cycle t, with the block idle, its payload packet's first
beats already offered with ``i_s_tvalid`` held high, and ``i_m_tready`` high,
has the first beat of its output packet on the port (``o_m_tvalid`` high) in
cycle t + 10. The figure is the same for every payload offset, header length
and program, including H = 0. A packet with no output bytes sends no beat and
has no latency.

Throughput
~~~~~~~~~~

When the PHV source and the packet buffer offer back-to-back packets with no
gap, ``i_m_tready`` stays high, every packet has H at least P (nothing net
popped) and at most 128 bytes of growth (H - P at most 128), and input
lengths are 64 to 9,216 bytes, the output carries a beat in every cycle from
the first packet's first beat on. Packets with H below P may leave idle cycles
on the output, because their output needs more input beats than output beats.

The PHV port accepts at most one PHV per cycle. It holds ``o_phv_ready`` low
while CTRL.ENABLE is clear, while 16 payload offsets wait for their payload
packets, for one cycle during READBACK, and while the head of the packet
pipeline cannot pass its packet to the crossbar. The head keeps a packet for
one cycle per header beat, and longer while the crossbar still holds header
beats of earlier packets that wait for the merger (a long payload, a payload
stall or sink backpressure).

Register map
------------

Registers are 32 bits wide. The block decodes an access in its setup phase
and drives ``o_prdata``, ``o_pready`` and ``o_pslverr`` from registers in the
access phase. Every access completes in its first access cycle, with
``o_pready`` high, except a COMMIT or READBACK write with ``i_pstrb[0]`` set
(see Program tables).

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4744_0100
     - [31:16] block code 0x4744, [15:8] major version, [7:0] minor
       version
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] ENABLE, accept PHVs
   * - 0x008
     - STATUS
     - RO
     - 0x2
     - [0] ACTIVE_BANK. [1] IDLE, no accepted PHV and no payload beat
       anywhere in the block
   * - 0x00C
     - SWAP
     - WO
     - ``-``
     - [0] write 1 to flip the active bank
   * - 0x010
     - MAX_LEN
     - RW
     - 0x2480
     - [13:0] maximum output frame length in bytes (9,344 at reset)
   * - 0x014
     - ERR_STATUS
     - W1C
     - 0x0
     - Sticky cause bits: [0] HDR_OVER, [1] RUNT, [2] UDP_ZERO, [3] LEN_WRAP,
       [4] IN_ERR, [5] TKEEP, [6] TRUNC, [7] NO_PROG
   * - 0x018
     - PROG_VALID
     - RO
     - 0x0
     - [15:0] valid bits of bank 0, [31:16] valid bits of bank 1
   * - 0x020
     - PKT_IN
     - RO
     - 0x0
     - PHVs accepted
   * - 0x024
     - PKT_OUT
     - RO
     - 0x0
     - Output packets whose tlast beat was taken by the sink
   * - 0x028
     - ERRORS
     - RO
     - 0x0
     - Packets with at least one error cause
   * - 0x02C
     - TRUNCS
     - RO
     - 0x0
     - Packets cut at MAX_LEN
   * - 0x030
     - DROPS
     - RO
     - 0x0
     - Packets with no output bytes
   * - 0x034
     - CNT_CLEAR
     - WO
     - ``-``
     - Write 1 to clear a counter. [0] PKT_IN, [1] PKT_OUT, [2] ERRORS,
       [3] TRUNCS, [4] DROPS
   * - 0x040
     - COMMIT
     - WO
     - ``-``
     - [3:0] program number. Checks the staged program and writes it to the
       shadow bank
   * - 0x044
     - READBACK
     - WO
     - ``-``
     - [3:0] program number. Loads the shadow bank's entry into the staging
       buffer
   * - 0x100 + 4s
     - STAGE_SLOT[s]
     - RW
     - 0x0
     - Staged slot s, s = 0 to 31: [7:0] BASE, [14:8] LEN, [20:16] INDEX,
       [24] PUSH, [25] POP
   * - 0x180
     - STAGE_POLICY
     - RW
     - 0x0
     - [4:0] IP4A_SLOT, [5] IP4A_CSUM, [6] IP4A_LEN, [12:8] IP4B_SLOT,
       [13] IP4B_CSUM, [14] IP4B_LEN, [20:16] UDP_SLOT, [21] UDP_CSUM,
       [22] UDP_LEN, [28:24] PH_SLOT, [29] PH_IPV6, [30] TUNNEL

Bits not listed read as zero and ignore writes. The counters are 32 bits wide
and wrap. The C header ``sw/include/gdp_regs.h`` carries the same map. ID reads
0x4744_0100 in release 1.0: block code 0x4744 for the deparser, major version
1, minor version 0.

PKT_IN counts at the PHV handshake. PKT_OUT, ERRORS and TRUNCS count at the
handshake of the packet's tlast beat on the output. DROPS, and ERRORS for a
dropped packet with a cause, count when the block discards the packet.
ERR_STATUS bits are set at the same points as ERRORS.

A write honours ``i_pstrb``, and a byte lane with its strobe clear is not
written. The command registers (SWAP, CNT_CLEAR, COMMIT and READBACK) act only
when ``i_pstrb[0]`` is set, and a command write with ``i_pstrb[0]`` clear has
no effect and no error.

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
   * - MAX_LEN write whose resulting value is below 64
     - ``o_pslverr`` high, MAX_LEN unchanged

No other access ends with ``o_pslverr`` high, apart from a COMMIT or READBACK
that fails as described under Program tables.

Timing of accesses
~~~~~~~~~~~~~~~~~~

A read returns the register as it is in the setup cycle of the transfer. The
counters, ERR_STATUS and STATUS can change in the setup and access cycles, and
such a change shows in the next read. A write takes effect at the end of the
access cycle in which ``o_pready`` is high. You can start the next setup phase
in the cycle after that, with no idle cycle, and it sees every effect of the
transfer before it. A read that follows a write in this way returns the written
value, and a read of STAGE_SLOT or STAGE_POLICY that follows a READBACK returns
the loaded entry.

Program tables
~~~~~~~~~~~~~~

The block holds two banks of 16 programs. The active bank serves packets, and
software writes only the other one, the shadow bank. Each entry has a valid
bit. Reset clears every valid bit and makes bank 0 active, and keeps the
entries themselves.

To load a program, you write STAGE_SLOT and STAGE_POLICY and then write COMMIT
with the program number. COMMIT takes two access cycles, with ``o_pready`` low
in the first and high in the second. When the staged program breaks a commit
rule, the second cycle has ``o_pslverr`` high and nothing is written.
Otherwise the entry of the shadow bank is written and its valid bit set at the
end of the second cycle.

READBACK takes three access cycles, with ``o_pready`` high in the third. When
the shadow entry's valid bit is clear, the third cycle has ``o_pslverr`` high
and the staging buffer is unchanged. Otherwise the staging buffer holds the
entry after the third cycle, with every STAGE_SLOT and STAGE_POLICY field as it
was committed. The array keeps LEN - 1 in six bits, so the LEN of an unused
slot reads back as ``((LEN - 1) mod 64) + 1``. READBACK holds ``o_phv_ready``
low in its second access cycle.

A SWAP write completes in one access cycle and flips ACTIVE_BANK at its end.
A PHV accepted in that same cycle uses the old bank, and a PHV accepted in any
later cycle uses the new one. Each packet reads its program once, in the cycle
of its PHV handshake, and keeps its own copy, so every packet sees one bank
whole and a later COMMIT, READBACK or SWAP never changes a packet already
accepted.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - PHV handshake and SWAP access cycle
     - The PHV uses the old bank
   * - PHV program read and READBACK read
     - Cannot meet, because READBACK holds ``o_phv_ready`` low in its read
       cycle
   * - PHV program read and COMMIT write
     - Both proceed. They address different banks
   * - PHV handshake and CTRL write
     - The PHV is accepted under the old ENABLE
   * - Counter event and CNT_CLEAR of that counter
     - The counter ends at 1, so no event is lost
   * - ERR_STATUS set and W1C of the same bit
     - The bit ends set
   * - Counter event or ERR_STATUS set in the setup cycle of a CNT_CLEAR or
       W1C write
     - The event comes first and the write clears it
   * - Counter event, ERR_STATUS set or IDLE change in the setup or access
       cycle of a read of that register
     - The read returns the value of the setup cycle. The change shows in the
       next read
   * - Write and a read of the same register in back-to-back transfers
     - The read returns the written value
   * - MAX_LEN write and traffic
     - Each packet uses one MAX_LEN value. Change MAX_LEN while STATUS.IDLE is
       set to know which value a packet uses

CTRL.ENABLE gates the PHV port only. Clearing it stops new PHVs from the next
cycle, and every packet already accepted finishes.

Reset
-----

``i_rst_n`` is the reset of the clock domain that the block shares with its
neighbours, so the PHV source, the packet buffer and the sink reset in the
same cycles, as both ends of an AXI4-Stream link do with ARESETn. While it is
low, ``o_phv_ready``, ``o_s_tready``, ``o_pready`` and ``o_m_tvalid`` are low
and no port accepts a transfer. Packets in flight are discarded. Control
state, the registers above, the counters, the active bank and the valid bits
take their reset values. The program entries keep their contents.

In the first cycle after ``i_rst_n`` rises you can start an APB access and
offer a PHV. The PHV waits until CTRL.ENABLE is set.

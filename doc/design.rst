Gerlach-DPRS design
===================

The block has two pipelines. The packet pipeline takes one PHV per cycle,
reads its program, decodes the slots, computes the field updates and ends in a
head register. The beat pipeline turns the packet at the head into header
beats, joins them with the payload and frames the output stream. What you see
at the ports and registers is specified in Gerlach-DPRS interface
specification.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Job
   * - ``gdp_top``
     - Ports and the wiring between the units, with no logic of its own
   * - ``gdp_pkt_pipe``
     - The PHV and metadata stage registers p1 to p7 with their valid bits,
       the pipeline advance and PHV ready, the patch write into the PHV, the
       control that rides with the first header beat
   * - ``gdp_apb_regs``
     - APB4 register file, staging buffer, commit rule check, readback, bank
       select and swap, valid bits, counters, error status
   * - ``gdp_prog_table``
     - Two banks of 16 programs in one 32-entry array, and the capture register
       that holds a packet's program word while it waits in p1
   * - ``gdp_rf_1r1w``
     - RAM wrapper, with a behavioural model in simulation and 16
       ``fakeregfile_32x46`` tiles in the asap7 build
   * - ``gdp_clock_gate``
     - Clock gate wrapper, with a latch and an AND in simulation and the asap7
       ``ICGx1`` cell in the asap7 build
   * - ``gdp_valid_decoder``
     - Emitted, pushed and popped flags, prefix sums of the slot lengths, header
       length, growth behind each policy slot, the slot map carried to the head
   * - ``gdp_field_updater``
     - New IPv4 and UDP lengths, two IPv4 header checksums, the UDP checksum by
       RFC 1624 from the parser's residual, the UDP zero rules, patch words
   * - ``gdp_hdr_xbar``
     - Header beats from lane-to-slot resolution (X1) and the 224-to-1 byte gather
       (X2), each with its own valid bit
   * - ``gdp_payload_merger``
     - Payload offset queue, removal of leading whole beats at the input, skid
       buffer, rotation with one carry beat, join with the header beats, runt and
       tkeep detection
   * - ``gdp_out_framer``
     - tkeep, tlast and tuser, truncation at MAX_LEN, zero-length drop, the
       two-entry output buffer, counter events

Pipeline
--------

A PHV accepted in cycle t moves through the stages below. The packet pipeline
advances as a whole when the head is empty or is being taken, so its stage
registers need no handshake of their own.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t
     - PHV and metadata handshake. The program read is issued to
       ``{active bank, program}`` and the valid bit is sampled
   * - t+1
     - Program word from the array (held in the capture register while the
       packet waits). Emitted flags and lengths
   * - t+2 to t+4
     - Prefix sums, header length, growth. Masked ones-complement sums
   * - t+5, t+6
     - New lengths, IPv4 checksums, UDP checksum, zero rules. Patch words are
       written into the PHV as the packet enters the head
   * - t+7
     - Head. Lane-to-slot resolution of header beat 0
   * - t+8
     - Byte gather of header beat 0
   * - t+9
     - Merger joins header beat 0 with the payload into the output buffer
   * - t+10
     - ``o_m_tvalid`` for the first beat

A program word is 700 bits, with slot 0 in the low bits and the policy above
slot 31. Each slot takes 21 bits, from the low end INDEX, PUSH, POP, BASE and
LEN - 1 in six bits. The policy takes 28 bits, its fields in the STAGE_POLICY
order without the unused register bits. The 16 tiles are 736 bits wide, and the
36 bits above the word are written as zero.

Every packet sends at least one header beat through the crossbar, and its
control (H, P and the causes known from the PHV) rides with those beats. A
packet with H = 0 sends one beat with no header bytes. This keeps the latency
independent of H and removes the control queue between head and merger, which
could deadlock a packet whose header needs three beats.

The PHV is needed twice, by the masked sums at the start and by the gather at
the end. It therefore travels through the stage registers p1 to p7 and the
crossbar's own copy, eight 1,792-bit registers with no reset. The stage
registers of ``gdp_pkt_pipe``, the decoder and the updater are clocked through
``gdp_clock_gate`` wrappers enabled by the pipeline advance, in place of a hold
multiplexer on every flop, so the advance net drives three clock gates rather
than about 19,000 multiplexers. The crossbar's X1 and X2 registers have gates of
their own on their load enables. Every clock gate takes ``i_test_enable``, so a
scan shift clocks the gated registers whatever their functional enable.

The payload merger and the output framer clock their wide data registers
through ``gdp_clock_gate`` wrappers too, and each of these gates takes
``i_test_enable``. The merger has one gate for the skid head, one for the second
skid entry and one for the carry beat. The framer has one gate for each of its
two buffer entries, which hold the beat data together with its count, last flag
and error causes. Each of these groups has 522 to 529 flops and no reset. The
skid head is loaded on every pop and on a push into an empty skid, the second
entry on every push, the carry when an output beat takes the head into it, and
a framer entry when a beat is pushed at its write pointer. A skid entry that is
loaded but stays empty is read only in lanes past the end of the packet, which
leave with their tkeep bits low. Loading the skid this way keeps the tail length
arithmetic out of the gate enables, which are the merger's output handshake or
the payload input handshake plus a few gates. The merger has no output beat
register of its own, because its beat is written straight into the framer's
buffer. The merger's packet control register (24 bits) and the 16 two-bit
entries of its offset queue keep their enable multiplexers, because a clock gate
and its own clock branch would save too little on so few flops. The control
state of both units keeps its reset and its ungated clock.

A gate goes only where it saves area on a group of 64 flops or more that share
one load enable. The program capture register, the APB staging buffer and the
register file do not meet that rule and keep their enable multiplexers. The
capture register loads from the multiplexer that already selects ``o_prog``
(the array word in the cycle after a packet read, the held word after it), so
a gate would remove no cell. APB writes the staging buffer one byte lane of one
slot at a time, and READBACK loads it whole. No group of 64 flops shares a
load enable, and a gate over a larger group would still need a hold
multiplexer on every flop that the write leaves alone. In the asap7 build the
register file is 16 ``fakeregfile_32x46`` tiles that hold their own data, and
its behavioural path is not synthesized.

Flow control
------------

``o_phv_ready`` depends only on registers, namely CTRL.ENABLE, the head, the
crossbar stages, the merger's offset queue and the READBACK hold. Through the
crossbar's ready it also sees the merger's state and the fill of the framer's
output buffer, all of them registers. The crossbar's X1 and X2 stages advance
when the next stage is free or being emptied, so the next packet's first
header beat waits, already gathered, while the merger finishes the current
packet. The payload port has a two-entry skid buffer with a
registered ready. The merger advances when the output buffer has room and every
input beat that the next output beat needs is present. The output buffer holds
two beats, ``o_m_tvalid`` comes from a register, and ``i_m_tready`` reaches only
that buffer.

The payload input stage takes P from the offset queue at the start of each
input packet and drops its ``floor(P/64)`` leading beats before the skid, so the
merger always starts a packet at the beat that holds byte P. With H at least P,
output beat k needs input beats up to k only, so the merger consumes at most
one input beat per output beat and the output never idles.

The APB read data, ready and error are registers. They are loaded in the setup
phase of each transfer and at the end of each COMMIT or READBACK wait, so no
APB input reaches an APB output. ``make synth`` fails when any path from an
input port to an output port is found, other than the reset gating of the four
handshakes.

Layout
------

The block is 285,201 cells after ``make synth``, too many to lay out at once,
so ``make pnr`` takes one unit at a time through the stock OpenROAD flow on
asap7. Plain ``make pnr`` lays out every unit of the three blocks in turn, each
at the size listed in the Makefile (``deparser_PNR_RUNS`` and the same lists of
the parser and the stage), prints a summary and fails if any run fails.
``BLOCK=<block>`` takes one block's units, and ``UNIT=<unit>`` one unit:

.. code-block:: sh

   make pnr BLOCK=deparser
   make pnr UNIT=gdp_payload_merger
   make pnr UNIT=gdp_hdr_xbar UNIT_SIZE=lanes8

Every unit runs from ``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc`` at
3.125 ns, judged for setup and hold at both WC and BC, and its own
``syn/pnr/<unit>.mk`` sets its utilization and placement density. A unit
under 40,000 cells runs at full size. The program table and the register file
run together as ``gdp_pnr_tables``, with the 16 ``fakeregfile_32x46`` tiles as
macros. When the flow ends, ``syn/pnr_report.py`` fails the target on a missing report or
section, an unrouted net, a router DRC violation or a negative setup or hold
slack at WC or BC, and it reports the enables of the clock gates on their own.
A full ``make pnr`` takes many hours, and the packet pipeline's detailed
routing alone needs about 20 GB, so on a 24 GB machine run the large units
alone.

Area by unit
~~~~~~~~~~~~

``make synth BLOCK=deparser`` gives the area of each unit against its row in
the plan. The block figure of 37,454 um2 meets its target because the margin
row and the smaller units absorb the rows that are exceeded.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Unit
     - Area (um2)
     - Plan row (um2)
   * - ``gdp_hdr_xbar``
     - 15,304
     - 11,500
   * - ``gdp_pkt_pipe``
     - 7,236
     - 6,000
   * - ``gdp_field_updater``, with its three masked sums
     - 6,875
     - 4,500
   * - Tables and APB (``gdp_rf_1r1w`` tiles, ``gdp_apb_regs``,
       ``gdp_prog_table``)
     - 3,022
     - 2,800
   * - ``gdp_valid_decoder``
     - 2,674
     - 2,800
   * - ``gdp_payload_merger``
     - 1,812
     - 2,500
   * - ``gdp_out_framer``
     - 532
     - 1,500

Constraints
~~~~~~~~~~~

The SDC gives every port of a unit its own minimum and maximum delay, from
what drives or loads it in the block. The clock uncertainty of 80 ps for setup
and 20 ps for hold is charged once per register-to-register path, at the flop
that captures it. The outputs of a unit are therefore timed against the
virtual clock, which carries no uncertainty, and the next unit's inputs are
timed into its flops with it. Charging it at every unit boundary as well would
take 80 ps from each unit along the ready chain (framer, merger, crossbar and
packet pipeline), although the chain is one path of one cycle.

The maximum delays count from the unit's own latest clock tree at WC, as if
its neighbours were clocked with it. The minimum delays count from the ideal
edge and carry the tree of the unit that launches the port. An input may change
as early as the earliest flop of its launching unit at BC plus 20 ps of
clock-to-output, and every output must hold until the same time for its own
unit. Hold at a unit boundary is therefore checked at both ends, and a launch
from a shallow tree is timed against a deeper capture. Where logic passes an
earlier launch through a unit, the output takes that launch: the ready and idle
chains start at the framer, and the head control carries the decoder's header
length through the packet pipeline. The block's ports take the figures of the
interface specification, with hold from the ideal edge and setup from the
unit's latest tree like any other port.

The SDC gives each unit a latest tree at WC and an earliest flop at BC, 45 %
of the latest rounded down to 10 ps. The earliest figure is what a unit's
neighbours assume, and a unit whose tree comes out earlier meets it with hold
buffers on its outputs. ``make pnr`` reports the trees that each layout got.
Because one SDC serves both corners, the hold check at WC also takes the
launch at BC, which is pessimistic. The flow repairs it with hold buffers, and
``syn/pnr/cts_repair.tcl`` raises the flow's cap on them after CTS. The
procedures that turn these figures into port delays are shared by the three
blocks' SDCs in ``syn/pnr/budgets.tcl``.

The layouts may use the platform's hold buffers ``HB1xp67`` to ``HB4xp67``,
which the platform leaves out with every other xp cell. The block's PHV port
may change 130 ps after the edge, and the packet pipeline's gated tree reaches
its flops at up to 471 ps at WC, so each PHV input bit needs over 300 ps of
hold delay there. ``HB4xp67`` gives 67 ps at WC for 0.102 um2 where ``BUFx2``
gives 24 ps for 0.073 um2, and the repair takes the buffer with the most delay
per area. With ``BUFx2`` alone the packet pipeline took 22,321 hold buffers
and failed global routing with 35,359 overflow at the die edge. With the hold
buffers it takes 6,726 and routes globally without overflow.

Reduced sizes
~~~~~~~~~~~~~

Two units are over 40,000 cells and run at a reduced size through their own
parameters, whose defaults keep the full logic. Each size is chosen so that
every pipeline stage keeps the longest path it has at full size.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Size
     - Why it stands for the full size
   * - ``gdp_hdr_xbar``
     - ``lanes4`` (``GATHER_LANES`` of 4)
     - Each of the 64 lanes is the same 224-to-1 byte select behind the same
       X1 lane map, and lane resolution in X1 stays whole. The base of lane 63
       and the carry into the next beat still pass every slot compare, all six
       scan levels and the carry add. The run leaves out load, because each
       byte of the X1 PHV register drives 4 gather lanes instead of 64
   * - ``gdp_field_updater``
     - ``ip4sums0`` (``IP4_SUMS`` of 0)
     - The two IPv4 header sums and old-length reads run in parallel with the
       UDP ones, and the UDP sum is the deepest of the three because of the
       pseudo-header weighting in front of its tree. Both IPv4 slots take the
       UDP sum and length word, so the checksum sums, length adders and wrap
       flag of the last two stages keep every input they have at full size.
       Before technology mapping, the longest path of each stage has the same
       number of gate levels at both sizes (83, 30, 20, 28 and 27). No make
       target makes this count

Results
~~~~~~~

Each row is one run of ``make pnr`` with the unit and size given, on the
current RTL, unit settings and SDC. These five runs used the configuration
before the hold buffers above were allowed, and have not been run again since.
Cells are counted after layout without fill and tap cells, and the area is the
placed design area. The block's area figure stays the one from ``make synth``.
The target of every row is the release check: every net routed, no DRC
violation, and no negative setup or hold slack at WC or BC. No run left a DRC
violation or an unrouted net.

.. list-table::
   :header-rows: 1
   :widths: 24 9 8 9 9 9 9 23

   * - Unit, size
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Clock gate enables, worst setup / hold (ps)
   * - ``gdp_out_framer``
     - 5,880
     - 798
     - 64.5
     - 13.3
     - 289.0
     - 34.3
     - 1,759.8 / 125.7
   * - ``gdp_payload_merger``
     - 17,665
     - 2,108
     - 16.9
     - 15.3
     - 271.6
     - 11.7
     - 1,128.7 / 175.8
   * - ``gdp_valid_decoder``
     - 19,093
     - 2,974
     - 102.1
     - 38.5
     - 301.1
     - 8.3
     - 868.7 / 151.3
   * - ``gdp_pnr_tables``, 16 tiles as macros
     - 15,242
     - 3,590
     - 37.7
     - 61.5
     - 299.2
     - 7.5
     - no clock gate
   * - ``gdp_field_updater``, ``ip4sums0``, hold repaired to 30 ps
     - 39,837
     - 4,348
     - 148.1
     - 42.1
     - 342.8
     - 12.2
     - 818.6 / 150.7

The worst setup path of each unit ends at a port, against the budget that the
SDC gives it (the framer's ``o_beat_ready``, the merger's ``o_beat_valid``
from its header input, the decoder's ``o_emitted_p2``, the program word
``o_prog`` of the tables, the updater's ``o_patch``).

The clock trees came out between 88 and 107 ps for the earliest flop at BC
and between 203 and 246 ps for the latest at WC, inside the SDC's latest
figures and earlier than its earliest ones. Each unit therefore holds its
outputs with hold buffers, and the WC hold check adds more (see Constraints).
The framer took 2,078 hold buffers, the merger 3,486, the decoder 2,409, the
tables 1,764 and the updater 616 of ``BUFx2``, so the routed units have 1.1 to
2.2 times their cells after synthesis.

``syn/pnr/gdp_field_updater.mk`` repairs the updater's hold to 30 ps,
because a repair to 10 ps ended 10.7 ps short at BC on its patch outputs
after routing.

Detailed routing
~~~~~~~~~~~~~~~~

The packet pipeline and the crossbar have no routed layout. Both route
globally without overflow on the current configuration, and ``make pnr-sta
PNR_STAGE=grt`` times their databases after global routing with estimated
wires:

.. list-table::
   :header-rows: 1
   :widths: 24 12 12 13 13 13 13

   * - Unit, size
     - Cells after CTS
     - Hold buffers
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
   * - ``gdp_pkt_pipe``
     - 53,147
     - 6,726
     - 19.2
     - 0.0
     - 50.0
     - 0.0
   * - ``gdp_hdr_xbar``, ``lanes4``
     - 36,016
     - 2,757
     - 42.6
     - 10.9
     - 235.1
     - 11.2

The packet pipeline's clock tree reaches its flops between 397.5 and 471.2 ps
at WC and between 239.7 and 281.5 ps at BC, and the crossbar's between 326.4
and 415.1 ps and between 200.8 and 272.1 ps. The packet pipeline's detailed
routing left 22,253 violations after its first pass on six threads and
reached 17,463 at 30 % of the second, at 20 GB, when the run ran out of memory
beside another layout. It has not been run again. The crossbar's detailed
routing has not been run on this configuration. On an earlier configuration
its first pass took 68 minutes and 15.3 GB and left 54,014 violations, 33,759
of them on M2.

The other units converged within a few passes. In their runs above, their
violations after each pass were:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Unit
     - Violations after each pass
     - Time, peak memory
   * - ``gdp_out_framer``
     - 560, 36, 13, none
     - 5 min, 2.5 GB
   * - ``gdp_payload_merger``
     - 4,371, 514, 338, 7, none
     - 23 min, 5.6 GB
   * - ``gdp_valid_decoder``
     - 3,290, 219, 87, 3, none
     - 13 min, 6.2 GB
   * - ``gdp_pnr_tables``
     - 4,878, 906, 792, 25, 1, 1, none
     - 25 min, 6.5 GB
   * - ``gdp_field_updater``, ``ip4sums0``
     - 20,046, 6,583, 6,422, 457, 42, 24, 23, 23, none
     - 73 min, 13.6 GB

``make pnr-drc-bins`` bins a unit's router violations by layer, type, cell
master and distance from the die edge and the ports.

Timing again
~~~~~~~~~~~~

``make pnr-sta UNIT=<unit> UNIT_SIZE=<size>`` times a unit that is already
laid out against the current ``syn/pnr/constraint.sdc``, at both corners,
without running the flow again. It reads the final database, or the database
after global routing with ``PNR_STAGE=grt``, writes ``sta_<stage>.rpt`` and
``sta_<stage>_paths.rpt`` next to the flow's own reports and judges them with
``syn/pnr_report.py``, so it fails on the same timing faults as ``make pnr``.
Set ``PNR_BUILD`` to time a copy of the layout folder.

Changes from the original plan
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Change
     - Reason
   * - A slot with push and pop both set is unused, and counts neither as pushed
       nor as popped
     - Unused slots with pop set and a valid index counted as popped headers and
       corrupted both lengths
   * - The control rides with the header beats, and every packet sends at least
       one beat
     - The control queue was written after the last header beat, which
       deadlocked headers of three beats, and an H = 0 packet skipped the
       crossbar and left one cycle early
   * - The covered sum m uses the pseudo-header of the packet's own L4 protocol,
       and a TCP checksum of zero is sent as 0xFFFF
     - An outer UDP checksum over an encapsulated TCP packet was wrong by the
       difference between the protocol values
   * - Commit rule R4 requires an even PH slot base and a length that holds the
       addresses
     - An odd base put each address byte into the wrong half of its word in the
       aligned masked sum
   * - Commit rule R5 requires the named slots to be distinct
     - Two updates on one slot would write the same words

Gate-level checks
-----------------

``make gls`` simulates the netlist of ``make synth`` (``GLS_NETLIST`` names
another) with the platform's cell models and the project's own models of
``fakeregfile_32x46`` and the clock gate cell. ``GLS_CHECKS`` picks the parts,
which run in this order:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Part
     - Simulator
     - What it checks
   * - ``reset``
     - Icarus
     - Reset from X with the data inputs at zero. Every control output must be
       known in each of the 64 cycles after reset
   * - ``traffic``
     - Icarus
     - From X, the registers are read after reset, and a packet whose program
       was never written is sent, then a packet through a committed 14-byte
       program. Each packet, the counters and ERR_STATUS are checked, with
       every control output known in every cycle and the data outputs known
       on every beat
   * - ``top``
     - Verilator
     - The top-level testbench is built on the netlist and runs the smoke and
       known-answer tests with seed 1

The two Icarus parts take about 3 minutes and 3 GB. The top-level part needs
about 7 GB of free memory and took 68 and 73 minutes in its two runs on the
8-core machine.

For the Verilator build, the sequential cell models are copied with their
timing-check notifier tied to 0 and a 10 ps clock-to-Q delay on each flop
output. Verilator updates the cells' flop tables like blocking assignments, so
flops on gated and ungated clocks would otherwise race. The netlist's C++ is
compiled with clang at ``-O0`` (``GLS_CXX`` picks another compiler), because
gcc 12 needs over 10 GB for some of its files.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Check
     - Result
     - Make target
   * - Control outputs known after a reset from X, data inputs at zero
     - 448 of 448 checks over 64 cycles
     - ``make gls GLS_CHECKS=reset``
   * - Traffic from X, three cases
     - 19 of 19 checks, no unknown output in 231 checked cycles
     - ``make gls GLS_CHECKS=traffic``
   * - Smoke test, seed 1
     - 16 of 16 checks
     - ``make gls GLS_CHECKS=top``
   * - Known-answer test, seed 1
     - 196 of 196 checks
     - ``make gls GLS_CHECKS=top``
   * - Control outputs known after a reset from X, data inputs unknown
     - 448 of 448 checks, on the earlier netlist only
     - the reset part's binary run with ``+DATA_X``

Every row but the last is from the netlist of the current RTL. The earlier
netlist came from the RTL before the layout parameters, the width names, the
concurrent invariant checks and the packet pipeline's masking of the
updater's causes. The first two of those changes are proved equal to the RTL
before them, as described under Layout. The masking is a functional change.

The packet pipeline clears UDP_ZERO and LEN_WRAP for a packet without a valid
program, because that packet's updater results come from a table entry that
may never have been written. Without the masking, the traffic part found
ERR_STATUS bits 2 and 3 unknown after that packet (17 of 19 checks). The
framer holds ``o_m_tlast`` and ``o_m_tuser`` low without a beat, because a
netlist without that failed the reset part with both outputs unknown in every
cycle (320 of 448 checks).

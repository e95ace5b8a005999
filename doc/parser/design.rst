Gerlach-DPRS parser design notes
================================

The parser takes a frame into one of two window buffers, walks its headers
through five parse stages that share one TCAM of 64 entries, and builds the
PHV once, after the last stage. The stages work on a four-cycle rhythm in
which two packets take turns.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Job
   * - ``gdp_parser_top``
     - Ports and wiring only
   * - ``gdp_prs_ingress``
     - Input skid with a registered ready, the packet output register, two
       window buffers with length, longer flag and UPSTREAM, the turn counter,
       START and PROGS sampled per packet, hand-off to stage 1, CTRL.ENABLE
   * - ``gdp_prs_stage``
     - One of five parse stages. Two packets (turns X and Y), each with its
       window copy and parse state, two lookups each
   * - ``gdp_prs_tcam``
     - 64 entries in flops, five lookup ports, commit write and readback read
   * - ``gdp_prs_extract``
     - Window and state after the last stage, five funnel-and-place lanes
       and the PHV register
   * - ``gdp_prs_csum``
     - C, m and ODD from the window and the marks
   * - ``gdp_prs_out``
     - Two-entry PHV and metadata buffer, the error program choice, the
       pipeline stall
   * - ``gdp_prs_apb_regs``
     - Register file, staging, COMMIT and READBACK sequencing, counters,
       ERR_STATUS, STATUS

The parser's own types are in ``gdp_prs_pkg``, which imports ``gdp_pkg`` for
the PHV and metadata widths. The parse state of one packet is ``parse_t``. It
carries the position, state, offsets, number of headers taken, length,
causes, bitmap,
program, marks and the list of up to 10 headers to extract. Only the window
and this state travel through the stages. The PHV is built once, after the
last stage.

Rhythm
------

A lookup takes two cycles, a compare cycle and a resolve cycle, with the TCAM's
match vector registered between them. Each stage holds two packets that take
turns, so that while one packet's key is compared the other's action is
resolved, and the key selector and TCAM port of every stage work in every
cycle.

The ingress keeps a two-bit phase, ``o_phase``, which every unit reads. It
counts 0, 1, 2, 3 in every cycle in which the pipeline advances while any
packet is in the stages, extraction or checksum or waits in the ingress for
its X state hand-off. Otherwise the phase reads 2 (``PH_X_WINDOW``), so a
packet that finds the pipeline empty is handed off at once as an X turn. A
stall (``i_advance`` low) holds the phase and every register of the pipeline,
the TCAM's match registers included.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Phase
     - Turn X
     - Turn Y
   * - 0
     - Compare A (key from window X, state X)
     - Resolve B, state Y leaves for the next stage. Window Y and state Y
       load from the stage before
   * - 1
     - Resolve A, state X updated in place
     - Compare A
   * - 2
     - Compare B. Window X loads from the stage before
     - Resolve A, state Y updated in place
   * - 3
     - Resolve B, state X leaves for the next stage and state X loads from
       the stage before
     - Compare B

The X window moves one cycle ahead of the X state. This is safe because a
window is only read in compare cycles, and it lets the windows move every two
cycles (X at the end of phase 2, Y at the end of phase 0) so that the ingress
and extraction see one packet every two cycles. Resolve reads the key bytes
that were registered with the compare, never the window.

Hand-off
~~~~~~~~

The ingress hands off a complete window at phase 2 (turn X) or phase 0
(turn Y). It drives ``o_win`` with ``o_win_valid`` high in that cycle and
samples START and PROGS. For turn Y it also drives ``o_init`` (the initial
``parse_t``, valid) in the same cycle. For turn X it keeps the initial state in
a small register and drives it on ``o_init`` in phase 3, when stage 1's X
state is free. ``o_init.valid`` is low in phases 3 and 0 without a hand-off.

The initial state has position 0, the sampled STATE, offsets and GEN, the
length and longer flag, UPSTREAM in its causes, the sampled default program in
``prog`` and the error program in ``err_prog``, and everything else zero.

The capture has two window buffers, filled and handed off in turn. A window
that waits for its turn therefore never holds up the next packet's beats.
With one buffer, a 3-beat packet would hold it for four cycles (three beats
and one cycle of waiting for the turn's parity) against 3.81 cycles of wire
time for a 129-byte frame, and the input would stall at wire pacing. A buffer
can take the next packet's first beat in the cycle of its own hand-off.

Stage
~~~~~

Inputs load as in the phase table. A stage loads window X at the end of phase
2 when ``i_win_x_valid`` is high, and window Y at the end of phase 0 when
``i_win_y_valid`` is high. It loads ``i_in`` into state X at the end of phase 3
and into state Y at the end of phase 0. ``o_win_x_valid`` and
``o_win_y_valid`` are the X and Y state valid bits, which are the right
qualifiers in phases 2 and 0. ``o_out`` is the resolve result in phase 3 (X)
and phase 0 (Y), with ``valid`` low in phases 1 and 2. ``o_state_x`` is the X
state register, used by extraction for the X packet's first five headers.

Compare cycle: the four key bytes are the window bytes at position + offset k,
zero at or past 256. The key goes to the TCAM port (``o_key``), and the stage
keeps the four key bytes for the resolve cycle.

The upper two bits of the position pick a 128-byte region of the window once
for all four key bytes, with bytes past 255 as zero. Each key byte then picks
its byte from the region by the low six position bits plus its offset, two
index bits per level, low bits first, because they settle first. Each level is
a one-hot four-way AND-OR, because the flow maps a tree of two-input muxes to
about two cells per mux.

In the resolve cycle the action's key byte and length mode give the variable
length, and position, variable length and constant are summed with one
carry-save step and one adder into the header end, which the window and packet
checks compare. States X and Y are written in alternate cycles, so they share
one next-state value.

Resolve cycle, for a packet that is valid and not done: with ``i_hit`` low the
parse ends with NO_MATCH. Otherwise the length comes from the action and the
kept key bytes, the WINDOW and SHORT checks run on position + length, and a
taken header applies its action: next state and offsets, position, bitmap
bit, program, marks (the first L4 mark only, and an IP mark only before it),
header list entry ``count`` (start, length, base, with ``en`` set when EXT_EN
is set), DONE and the count of headers taken. The 10th taken header without
DONE sets DEPTH. NO_MATCH, WINDOW, SHORT, DEPTH and DONE set ``done``, and
UPSTREAM, which comes from the ingress, does not. A packet that is done passes
through unchanged.

Window registers sit behind ``gdp_clock_gate`` with the load and
``i_advance`` as the enable, and have no reset. State valid bits are reset.

TCAM
~~~~

Port p compares ``i_key[p]`` with every valid entry in the compare cycle and
registers the 64-bit match vector when ``i_advance`` is high. In the next
cycle it picks the lowest-numbered match and drives ``o_hit[p]`` and that
entry's action on ``o_action[p]``.

``i_commit`` is a one-cycle request with ``i_commit_idx`` and
``i_commit_entry``. The value, mask and valid bit are written at the end of
that cycle, and the action, kept in a pending register, at the end of the
next cycle whatever ``i_advance`` does. The register file raises ``i_commit``
in the first access cycle of a COMMIT, so the action lands in its second,
before any later access can start. Commits are at least three cycles apart,
one pending register is enough, and the register file never waits for the
TCAM. ``o_read_entry`` is the entry
``i_read_idx`` selects. Reset clears the valid bits only, and an action
whose write falls in a reset cycle is dropped. Values, masks and actions sit
behind one clock gate per entry.

A lookup that compared against the old value must also resolve with the old
action. When the pipeline advances in the cycle of the action write, the
match registers take the compare against the new entry at the same edge and
the two stay in step. When the pipeline is stalled in that cycle, the match
registers keep the compare against the old entry, and the TCAM freezes its
outputs instead. At that edge it copies the five resolved actions into hold
registers, and it drives ``o_action`` from the copies until the next
advance, when the match registers load the new compare. A second commit in
the same stall leaves the copies alone. ``o_hit`` needs no copy, because it
depends on the match registers only.

The copies take 5 x 83 flops behind one clock gate and one freeze flop. On the
resolve path they add one two-input mux after the one-hot action select, and
its select comes from the freeze flop.

Each ternary bit is split once, for all five ports, into a bit that rejects a
key bit of one (value and mask set) and a bit that rejects a key bit of zero
(mask set, value clear), so a port's mismatch per bit is one AND-OR gate on
the key bit and its inverse. The lowest match comes from a sparse prefix OR of
six levels, whose top also gives ``o_hit``. READBACK reads the stored value
and mask through a one-hot select, so it returns what was written.

Extraction
~~~~~~~~~~

Extraction keeps one window register E and one state register S. E loads from
``i_win_x`` at the end of phase 2 and from ``i_win_y`` at the end of phase 0,
when the matching valid is high. S loads ``i_in`` at the end of phases 3 and
0 when it is valid.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Step
     - X packet
     - Y packet
   * - Lanes, headers 0 to 4 over a zero PHV
     - Phase 3, headers from ``i_x_hdrs``
     - Phase 1, headers from S
   * - Lanes, headers 5 to 9 over that result
     - Phase 0, headers from S
     - Phase 2, headers from S
   * - ``o_phv_valid``, PHV register and ``o_info`` hold the result
     - Phase 1
     - Phase 3
   * - ``o_csum_start``, checksum reads E and S
     - Phase 0
     - Phase 2

Lane i takes header i in the first step and header i + 5 in the second, and
higher lanes win over lower ones within a step, so a header taken later
always lands over an earlier one. A lane funnels the 64 bytes from the
header's start out of E, places them at the header's base and masks PHV bytes
base to base + n - 1, with n the smaller of len and 64. Bytes at or past 224
are dropped.

The funnel is eight two-way levels, one per bit of the start, with the
largest shift first. Each level keeps the 64 bytes and the bytes that the
levels after it can still shift in, so the first level keeps 191 bytes and
the last keeps 64. The placement is eight two-way levels, one per bit of the
base, with the smallest shift first, and grows from 65 bytes to the 224 bytes
of the PHV. A placement level has a select for 63 bytes only, because a byte
below its shift or past its input has a single source.

A level byte whose source lies outside the level's input keeps its own byte
or takes the shifted byte instead of a zero. Such a byte reaches only PHV
bytes that the mask drops. The first funnel level therefore needs no wrap
around the end of E, because a header never runs past it.

``o_info`` holds the finished packet's bitmap, P (its position), program,
error program and causes, and stays valid with ``o_phv_valid``.

Checksum
~~~~~~~~

The checksum reads E and S in the cycle of ``i_start`` and keeps only partial
results. ``o_valid`` is high two cycles later (phase 2 for X, phase 0 for Y)
with ``o_csum``, and the output buffer writes it at the end of that cycle.
Word alignment to the L4 header is handled by summing in the window's own
word alignment and swapping the bytes of the sum when l is odd. The
pseudo-header addresses are byte ranges of the window too.

Output buffer and stall
~~~~~~~~~~~~~~~~~~~~~~~

An entry is allocated with the PHV and ``o_info`` when ``i_phv_valid`` is high
and completed with C, m and ODD when ``i_csum_valid`` is high one cycle later.
The head entry is offered on the PHV port once it is complete. The error flag
is set when any cause or ODD is set, and the program is then the error
program.

``o_advance`` is low in a cycle in which ``i_phv_valid`` is high and both
entries are allocated. It is computed from registers only. With the PHV port
ready, an entry lives three cycles and entries are allocated two cycles apart,
so the pipeline never stalls.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Work, for a packet that finds the block idle
   * - W
     - Last window beat accepted into the input skid
   * - W + 1
     - Beat written into the capture and the packet output register
   * - W + 2 = T
     - Turn X, window into stage 1
   * - T + 1
     - Initial state into stage 1
   * - T + 2 to T + 21
     - Ten lookups, two per stage
   * - T + 21, T + 22
     - Extraction lanes
   * - T + 22 to T + 24
     - Checksum
   * - T + 23
     - PHV into the output buffer
   * - T + 24
     - C and m into the output buffer
   * - T + 25
     - ``o_phv_valid`` high, W + 27

A Y packet's lookups start one cycle after its turn and an X packet's two
cycles after, and an X packet's first lane step runs beside its last resolve,
so both turns reach extraction at T + 21 and see 25 cycles from the turn.

Windows in flight
-----------------

The block holds 13 window copies of 2,048 bits: two in the capture, two in
each stage and one in extraction. They are the largest flop cost of the
parser. The plan counted 12, with one capture buffer, which misses the
throughput target as described under Hand-off.

Layout
------

``make pnr BLOCK=parser`` lays out the parser's units one at a time through
the stock flow, as the deparser's layouts do, from ``syn/pnr/config.mk`` and
``syn/pnr/parser_constraint.sdc`` at 3.125 ns, judged for setup and hold at WC
and BC. The SDC gives every port of a unit its own minimum and maximum delay
from what drives or loads it in the parser, with the shared budget procedures
of ``syn/pnr/budgets.tcl``. Its clock tree figures are those of the deparser
or stage unit with the nearest count of gated flops. The five stages are one
module, so ``gdp_prs_stage`` is laid out once.

The parser maps to the platform's xp cells in synthesis and layout alike,
because its lanes, key selects and compares are wide two-way selects that the
xp cells take at about three quarters of the area. The platform leaves them
out by default for pin access, and the routed units below have no DRC
violation with them.

.. list-table::
   :header-rows: 1
   :widths: 22 9 8 9 9 9 9 25

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Result
   * - ``gdp_prs_out``
     - 14,275
     - 2,128
     - 8.3
     - 23.2
     - 88.0
     - 12.6
     - met
   * - ``gdp_prs_apb_regs``
     - 2,968
     - 333
     - 62.4
     - 55.8
     - 296.0
     - 1.8
     - met

Each row is one run of ``make pnr UNIT=<unit>``. Cells are counted after
layout without fill and tap cells. The ingress (17,344 cells after
synthesis), the stage (25,011) and the checksum (25,926) have not been laid
out, and ``make pnr-sta UNIT=<unit> PNR_STAGE=floorplan`` times their
floorplans with 173.4, 180.2 and 122.5 ps of setup slack at WC. The TCAM
(113,846 cells) and the extraction (189,476) are over the 40,000 cells that
one layout takes, have no reduced size yet and have not been laid out. The
extraction's floorplan misses setup at WC by 269.8 ps. These floorplan figures
were taken before the parser moved to the xp cells.

Synthesis
---------

``make synth BLOCK=parser`` maps the parser to 460,041 cells and times the
netlist at WC before placement, with the clock at 3.125 ns and 80 ps of
uncertainty. The block meets setup with 1,116 ps to spare and has no path from
an input port to an output port other than the reset gating of the four
handshakes. The table gives each unit's area against its row in the plan and
the worst setup slack into its registers. The plan's rows and a margin of
3,100 um2 add up to the block's target of 45,000 um2, which the block misses
at 46,478 um2.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Unit
     - Area (um2)
     - Plan row (um2)
     - Setup slack (ps)
   * - ``gdp_prs_extract``, five lanes, its window and the PHV register
     - 14,418
     - 10,500
     - 1,360
   * - ``gdp_prs_stage``, five, with two window copies each
     - 14,040
     - 14,500
     - 1,337
   * - ``gdp_prs_tcam``, 64 entries and five lookup ports
     - 11,118
     - 10,500
     - 1,231
   * - ``gdp_prs_ingress``, two window buffers
     - 2,648
     - 2,000
     - 1,368
   * - ``gdp_prs_csum``
     - 2,538
     - 2,000
     - 1,657
   * - ``gdp_prs_out``
     - 1,461
     - 1,200
     - 1,630
   * - ``gdp_prs_apb_regs``
     - 255
     - 1,200
     - 1,116

The TCAM's worst path is the lookup compare cycle, from the pipeline advance
through a stage's key select to the TCAM port register (1,784 ps arrival). The
stages' worst path is the resolve cycle, from the TCAM port register to the
stage state (1,674 ps). The register file's worst path starts at
``i_phv_ready`` against its 40 % input budget. Flops take about 14,800 um2 of
the block (50,728 flops), and the 13 window copies alone about 7,800 um2.

Gate-level checks
-----------------

``make gls BLOCK=parser`` simulates the netlist of ``make synth BLOCK=parser``
with the platform's cell models and the project's model of the clock gate
cell, in the same parts as the deparser's checks:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Part
     - Simulator
     - What it checks
   * - ``reset``
     - Icarus
     - Reset is held for 4 cycles from X with the data inputs at zero, and an
       APB read of ID starts in the first cycle after it. ``o_s_tready``,
       ``o_m_tvalid``, ``o_m_tlast``, ``o_m_tuser``, ``o_phv_valid``,
       ``o_phv_error``, ``o_phv_cause``, ``o_pready`` and ``o_pslverr`` must be
       known in each of the 64 cycles after reset
   * - ``traffic``
     - Icarus
     - From X, a graph of four entries is loaded (Ethernet, IPv4 with IHL 5
       and protocol 17, UDP, and an 0x88B5 frame) and four packets are sent
       back to back while the PHV port is stalled for 60 cycles. Each PHV and
       its metadata, the packet output, the counters and ERR_STATUS are
       compared with values worked out from the specification, and every
       control output must be known in every cycle
   * - ``top``
     - Verilator
     - ``tb_parser`` is built on the netlist and runs the smoke and
       known-answer tests

Icarus 13 cannot compile the reference model, so the traffic part's expected
values are written into its testbench. The model gives the same values under
Verilator. On the netlist of ``make synth BLOCK=parser`` the two Icarus parts
take about 3 minutes and 6 GB, most of it to compile the netlist, and give
the results below.

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Check
     - Result
     - Make target
   * - Control outputs known after a reset from X, data inputs at zero, and
       the ID read
     - 595 of 595 checks
     - ``make gls BLOCK=parser GLS_CHECKS=reset``
   * - Traffic from X, four packets
     - 52 of 52 checks, no unknown output in 282 checked cycles
     - ``make gls BLOCK=parser GLS_CHECKS=traffic``
   * - Smoke and known-answer tests on the netlist
     - not run
     - ``make gls BLOCK=parser GLS_CHECKS=top``

The packet output holds ``o_m_tlast`` and ``o_m_tuser`` low without a beat, and
the PHV port holds the error flag and causes low without a PHV, so these four
outputs are known after reset without a packet.

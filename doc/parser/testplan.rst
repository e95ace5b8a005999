Gerlach-DPRS parser test plan
=============================

The parser is checked at two levels. The unit testbenches drive one unit
through its ports against a model of that unit's job in the design notes. The
top-level tests run ``gdp_parser_top`` in ``tb_parser`` against the
reference model ``prs_model_pkg``, which is written from the interface
specification. The model predicts every PHV with its bitmap, program, P, C, m
and causes from the graph and registers in force at the packet's turn, and
the PHV sink compares each handshake with the prediction, in order. The packet
sink compares every output beat with the beat that was sent, including
``o_m_tuser``. At the end of each test the counters and ERR_STATUS are read
over APB and compared with the counts of the sinks, and STATUS must read IDLE.

Building and running
--------------------

``make test-parser`` builds every unit testbench and ``tb_parser`` into
``$(BUILD)/parser`` and runs the lists ``dv/parser/unit/*/tests.txt`` and
``dv/parser/top/tests.txt``. A unit without a list runs once with seed 1. You
can run one test by hand:

.. code-block:: sh

   build/parser/top/Vtb_parser +TEST=errors +SEED=1 +verilator+rand+reset+2 \
     +verilator+seed+1

The ``kat`` test also takes ``+CASES=<dir>``, a directory that
``dv/parser/scripts/prs_scapy.py gen`` fills with the register writes, the
packets and the PHVs that scapy expects. The runner expands
``+CASES=@std`` into a fresh directory built from
``dv/tests/cases/parser_std.txt``.

Every run prints its progress and ends with a line ``N passed, M failed``. A
run fails on any failed check, on no passed check, and when no handshake
happens for the watchdog time while beats or PHVs are outstanding.

Checks on every packet
----------------------

Besides the PHV and beat comparisons, ``tb_parser`` checks these rules in every
cycle:

* a valid on any of the three streams stays high, with its data stable, until
  the transfer is taken (the input rule checks the testbench itself);
* the four handshake outputs are known out of reset and low in every cycle of
  reset;
* a PHV is offered only after all but the last of its window beats have left
  on the packet output.

Every APB access is checked as it completes. ``o_pslverr`` must match the
register map, a COMMIT with ``i_pstrb[0]`` set must take exactly two access
cycles, every other access one, and a read of a register whose value the
model knows must return it.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 14 66 20

   * - Unit
     - What it checks
     - Runs
   * - ``apb``
     - ``gdp_prs_apb_regs`` against a register model with a TCAM stand-in:
       reset values, round trips with strobes, error responses, W1C and the
       counters with events in the setup and access cycles, STATUS from the
       busy and old-generation inputs, START and START_OFFSETS, COMMIT and
       READBACK timing, also in the first setup cycle after a COMMIT, and
       back-to-back accesses
     - 1
   * - ``csum``
     - ``gdp_prs_csum`` against C, m and ODD computed word by word from the
       specification, for directed and random windows and marks, with a list
       of scenarios that must each be reached
     - 1
   * - ``extract``
     - ``gdp_prs_extract`` against headers applied in order onto a zero PHV,
       for X and Y packets, with corners such as overlaps within and across
       the two lane steps, headers that start in the window below their PHV
       base, every start-to-base distance, headers over 64 bytes, headers
       past PHV byte 223 and a stall while the PHV waits
     - 1
   * - ``ingress``
     - ``gdp_prs_ingress`` against the window, length, longer flag, UPSTREAM
       and turn the specification gives: single-beat bursts, ENABLE, reset in
       traffic and wire pacing. In a burst of 40 single-beat packets the first
       six must be taken in consecutive cycles from the first offer and the
       rest one every two cycles, and all 40 must be handed off
     - 4 seeds
   * - ``model``
     - ``prs_model_pkg`` itself against hand values for IPv4, IPv6, every
       cause, the registers and a parse whose lookups read the TCAM before and
       after a COMMIT, and against the graph generator on random graphs
     - 1
   * - ``stage``
     - One ``gdp_prs_stage`` with a TCAM model, X and Y packets with their
       expected parse and COMMITs placed around single lookups, also in
       stalls that hold the lookup between its compare and its resolve, two
       COMMITs in one stall and a COMMIT in the cycle a stall ends
     - 1

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - What it checks
     - Seeds
   * - ``smoke``
     - A graph of Ethernet, IPv4 and UDP or TCP. UDP frames of 42 to 700
       bytes, a TCP frame, ARP and an IPv4 header with options (NO_MATCH), a
       41-byte runt (SHORT), then 20 frames under gaps and backpressure
     - 1
   * - ``random``
     - Two rounds per seed of a random graph of 1 to 64 entries and 150
       packets of up to 2,000 bytes, with random gaps, ready rates and
       ``i_s_tuser`` on beats before the last
     - 1 to 8
   * - ``kat``
     - The standard graph and the scapy cases of ``parser_std.txt`` (seeds 1
       and 2) and of ``parser_ext_bound.txt`` (seed 1), whose IPv6
       extension headers of 72 to 2,048 bytes are parsed whole or end in
       WINDOW or SHORT. Each PHV is compared with the values scapy computed,
       and every case where the model differs from scapy is printed
     - 1, 2
   * - ``errors``
     - Each cause at its boundary on a graph whose headers carry their own
       kind and length: P of 254, 255 and 256, a header ending exactly at the
       packet's end and one byte past it, WINDOW and SHORT together, 9, 10
       and 11 lookups, NO_MATCH at the first and tenth lookup, ODD and
       UPSTREAM alone, and each pair of causes that the graph can make,
       UPSTREAM with WINDOW and with ODD among them
     - 1, 2
   * - ``lookahead``
     - Steps of length zero, at the start, in the middle, in a loop that ends
       with DEPTH, past the window and at P of 255
     - 1
   * - ``overlap``
     - Extractions that overlap in the PHV, fixed and 60 random stacks
     - 1, 2
   * - ``phv223``
     - Extractions that end at and run past PHV byte 223
     - 1
   * - ``ext_bound``
     - Headers of 63, 64 and 65 bytes and of 96 to 248 bytes, with the
       length from LEN_CONST and from each length mode. Each PHV must equal
       bytes written by hand from the specification, and the model must
       give the same: only the first 64 bytes are placed, a header can end
       exactly at PHV byte 223 or run past it, an earlier header keeps its
       bytes from EXT_BASE + 64 on, and the next header is looked up after
       the whole length. Then SHORT and WINDOW of a long header, L4 headers
       of 72 to 248 bytes, and 80 random stacks against the model
     - 1, 2
   * - ``upstream``
     - ``i_s_tuser`` on the last beat inside and after the window, a short
       beat before the last, last beats whose tkeep has a gap or is empty,
       and ``i_s_tuser`` on beats before the last
     - 1, 2
   * - ``burst``
     - 40 single-beat packets back to back. The first six are taken in
       consecutive cycles and the rest one every two cycles, and every PHV
       comes at the cycle the turn rules give
     - 1
   * - ``wire_pace``
     - Frames of 64 to 9,216 bytes at 100GbE wire pacing with both outputs
       ready. No input stall is allowed, and every PHV comes at the cycle the
       turn rules give
     - 1, 2
   * - ``stalls``
     - Spans of 300 to 2,000 cycles with the PHV port, the packet output or
       both held, on a random graph
     - 1 to 3
   * - ``commit_live``
     - A COMMIT whose first access cycle is the compare cycle of a lookup on
       its entry, or the cycle before, on X and Y turns, and a PROGS write in
       the turn cycle and the cycle before. Then entry 5 changes twelve times
       under traffic
     - 1, 2
   * - ``gen_change``
     - The graph change of the specification while the PHV port is held:
       COMMIT of a generation-1 entry, START, DRAIN polled until clear, a
       second COMMIT that must end in two access cycles while the port is
       still held, and the old entry removed. No packet may show the old graph after one shows the
       new. While the port holds a NO_MATCH PHV at its head, PHV_OUT, ERRORS
       and ERR_STATUS must count only the PHVs taken
     - 1 to 3
   * - ``enable``
     - CTRL.ENABLE cleared during a long packet and against a stream of
       single-beat packets. No first beat is taken from two cycles after the
       clear, and every started packet finishes. Then a first beat offered
       in the access cycle of the clear or in the cycle after it must be
       taken at once, one offered two cycles after it must wait, and a
       waiting first beat must be taken exactly two cycles after the access
       cycle of the write that sets ENABLE again
     - 1, 2
   * - ``reset_mid``
     - Reset three times in traffic, once with the PHV port held. A beat and
       an APB setup come in the first cycle after reset, registers read their
       reset values, entries keep their contents with the valid bit clear,
       and the first packet waits for ENABLE. Then reset comes in the second
       access cycle of a COMMIT. ``o_pready`` must stay low, an ID read must
       complete in the first cycle after reset, the entry must read back
       with the value and mask of the first access cycle, its old action and
       the valid bit clear, and the next COMMIT must take two access cycles
     - 1 to 3
   * - ``latency``
     - ``o_phv_valid`` at W + 27 for a packet that finds the block idle, for
       lengths of 42 to 1,000 bytes with and without input gaps and for a
       NO_MATCH packet, and a second packet 1 to 5 cycles behind the first
       at the cycle of its turn. A second packet whose W + 2 is 23, 24 or 25
       cycles after the first's turn must turn at T + 24, T + 24 and
       T + 25, because the turns stop after T + 24. Last, six packets of one
       and four beats meet a held or randomly ready packet output, and each
       ``o_phv_valid`` must rise 25 cycles after V, the first cycle in which
       the packet's last window beat is offered on the packet output
     - 1
   * - ``regs``
     - Reset values, round trips with random strobes, RO, unmapped and WO
       accesses, counters, ERR_STATUS and its W1C, CNT_CLEAR with and without
       ``i_pstrb[0]``, and READBACK of committed entries. STATUS.IDLE must
       read clear while a beat waits on the held packet output after its PHV
       has left, and while a frame is stopped after two of its window beats
       or after six beats with its PHV taken
     - 1, 2
   * - ``readback_wait``
     - Two rounds of two COMMITs while the held PHV port stalls the
       pipeline, then a READBACK of the first entry in the first setup cycle
       after the second COMMIT. The READBACK must end in one access cycle
       while the port is still held, and the staging registers must then
       read the committed entry
     - 1, 2
   * - ``cmd_stall``
     - Six stalls in which the held PHV port keeps 8 or 14 frames in the
       block for at least 2,000 cycles while 6 more wait at the input. In
       each stall a COMMIT is followed by a second command: a COMMIT to
       entry 61 right after the one to entry 60, a READBACK of 61 after a
       COMMIT to 61, a READBACK of 60 after a COMMIT to 7, two COMMITs to
       60, COMMITs to 7 and 61, and a READBACK of 7 after a COMMIT to 61, the
       last three after 2,000 cycles of stall. A COMMIT must take two access
       cycles and a READBACK one. An access still waiting after 2,000 access
       cycles fails, and the port is then released so that the test goes on.
       Entries 60, 61 and 7 are the UDP port, TCP port and last destination
       options entries that the held and later packets look up, and each
       version has a key and an action of its own. Each PHV must be one of
       the results the model gives when every lookup reads one TCAM image
       whole, never older than the one the lookup before it read, so an
       entry seen with its new key and old action, or the reverse, fails.
       After each READBACK the staging registers must read the committed
       entry, and after the second command PHV_OUT, ERRORS and ERR_STATUS
       must count only the PHVs taken
     - 1, 2

Formal proofs
-------------

``make formal BLOCK=parser`` runs the proofs listed in
``formal/parser/proofs.txt`` in the way described under Formal proofs in
Gerlach-DPRS test plan, with build folders under
``$(BUILD)/formal/parser``.

STATUS.DRAIN is formed from registers in the same cycle, with no register
delay. A START write changes START.GEN at the end of its access cycle, so
DRAIN is set from the next cycle on while an older packet remains. It clears
in the first cycle in which no packet of the old generation is left, which is
the cycle after the last one leaves stage 5 for extraction. A window that
waits in the capture has not sampled START yet and takes the new GEN at its
turn. The only old packet that the ingress can hold is therefore an X packet
between its turn and phase 3, whose initial state waits in ``hold_r``.

.. list-table::
   :header-rows: 1
   :widths: 14 34 12 16 24

   * - Proof
     - Properties
     - Engine
     - Kind
     - Reduced
   * - ``prs_out_order``
     - The output buffer hands out PHVs in the order it took them, each
       unchanged with its checksum words, never one that was not taken, and
       none twice. ``o_phv_valid`` and the PHV stay steady while the sink
       stalls, ``o_advance`` follows the buffer's room, and a followed PHV
       leaves within two ready cycles of reaching the head
     - smtbmc
     - unbounded, k-induction depth 3
     - The output buffer alone. Checksum words arrive one cycle after their
       PHV, and PHVs at least two cycles apart
   * - ``prs_out_cover``
     - A stall, a held PHV taken, and a followed PHV leaving behind another
     - smtbmc
     - cover, depth 10
     - As ``prs_out_order``
   * - ``prs_ingress_order``
     - The ingress hands its beats to the capture in order, each unchanged,
       none extra and none twice, holds a stalled beat steady, and keeps
       ``o_s_tready`` and ``o_m_tvalid`` low in reset
     - smtbmc
     - unbounded, k-induction depth 3
     - The ingress alone. The pipeline stalls only while extraction holds a
       PHV for the output buffer
   * - ``prs_ingress_progress``
     - A followed beat leaves the ingress within 5 ready cycles
     - abc pdr
     - unbounded
     - As ``prs_ingress_order``, with the order lemmas removed
   * - ``prs_ingress_comb``
     - No path from a data or handshake input to ``o_s_tready`` or the
       ``o_m_*`` outputs, and only the reset gating reaches them from
       ``i_rst_n``
     - Yosys ``select``
     - structural, depth 1
     - The ingress netlist
   * - ``prs_ingress_cover``
     - A stalled output beat taken, a followed beat leaving behind two
       others, and three beats in the ingress
     - smtbmc
     - cover, depth 12
     - As ``prs_ingress_order``
   * - ``prs_ports_comb``
     - No path from an input of ``gdp_parser_top`` to an output but the
       reset gating of ``o_s_tready``, ``o_m_tvalid``, ``o_phv_valid`` and
       ``o_pready``
     - Yosys ``select``
     - structural, depth 1
     - The whole parser netlist
   * - ``prs_drain``
     - STATUS.DRAIN is set in exactly the cycles in which a packet whose GEN
       differs from START.GEN holds its initial state in the ingress or its
       parse state in one of the five stages, and a STATUS read returns the
       bit of its setup cycle. Each packet's GEN is followed by
       ``gdp_prs_drain_track``, which tags the packet at its hand-off with
       START.GEN as written over APB and moves the tag with the turns
     - abc pdr
     - unbounded
     - The register file, the ingress and the five stages only. The TCAM's
       hit and action are free in every cycle. The key bytes kept for the
       resolve are cut points, so the windows drop out. Extraction, checksum
       and the output buffer are replaced by free busy flags and a free
       ``advance``
   * - ``prs_drain_cover``
     - A START that changes GEN while old packets are in the stages and new
       ones follow, then DRAIN falling, with no further START write, as the
       last old packet leaves stage 5 (reached in step 27)
     - smtbmc
     - cover, depth 30
     - As ``prs_drain``
   * - ``prs_apb_commit``
     - A COMMIT with ``i_pstrb[0]`` set takes exactly two access cycles.
       ``o_commit`` pulses once, in its first access cycle, with the entry
       index from ``i_pwdata``, and ``o_pready`` rises in the next cycle.
       Every other access takes one cycle, two pulses are at least three
       cycles apart, and no READBACK ends in the cycle after a pulse, when
       the TCAM writes the action
     - abc pdr
     - unbounded
     - The register file alone, with every other input free
   * - ``prs_apb_cover``
     - A COMMIT and a READBACK whose setup cycle follows the last cycle of
       a COMMIT (both reached in step 6)
     - smtbmc
     - cover, depth 12
     - As ``prs_apb_commit``

The lemmas of ``prs_drain`` tie the tags to ``pending_x_r`` and
``hold_r.start.gen`` of ``gdp_prs_ingress`` and to ``valid_x_r``,
``valid_y_r`` and the ``gen`` fields of ``state_x_r`` and ``state_y_r`` in
each stage, and say that a held X state waits only in phase 3. The properties
and lemmas also stand as concurrent assertions with the same names in
``dv/parser/sva/gdp_prs_drain_sva.sv``, which is bound into
``gdp_parser_top`` and runs in every ``tb_parser`` test.

The planted fault M22 of ``dv/mutants/parser_mutants.tsv`` survives its test
and is waived as equivalent. ``formal/parser/prs_m22_equiv.eqy`` proves it
with eqy against the design, in all 7,182 partitions of the ingress with the
SAT strategy, in about 12 minutes. You run it from the copy that
``dv/mutants/mutants.py run --block parser --only M22`` leaves:

.. code-block:: sh

   cd build/mutants-parser/M22
   eqy -f -d ../../eqy-m22 ../../../formal/parser/prs_m22_equiv.eqy

Coverage
--------

``make coverage BLOCK=parser`` builds the parser's unit testbenches and
``tb_parser`` again with ``--coverage-line --coverage-user`` into
``$(BUILD)/cov/parser`` and runs the same lists as ``make test-parser``. Each
run writes its own data file. ``dv/scripts/coverage.py`` merges them into
``$(BUILD)/cov/parser/merged.dat``, prints the figures of each file and of the
block, and leaves annotated sources in ``$(BUILD)/cov/parser/annotated``.
``make coverage BLOCK=all`` runs the coverage of the deparser, the parser
and the stage, in that order.

.. code-block:: sh

   make coverage BLOCK=parser BUILD=build JOBS=4

The figures count the files ``rtl/gdp_prs_*.sv`` and
``rtl/gdp_parser_top.sv``. The shared clock gate and FIFO are counted with the
deparser. Points are counted and assertion sections are left out as described
under Coverage in Gerlach-DPRS test plan. The target fails in any of these
cases:

* A run fails, or a run writes no data file.
* The block is below 90 % of its lines or below 90 % of its branches.
* A bin of a cover point below was never hit, or a cover point in the data is
  missing from the table below, or the other way round.
* An exclusion matches no point, or matches a point that was hit.

Exclusions
~~~~~~~~~~

The parser's exclusions are in ``dv/parser/coverage/exclusions.txt``, in the
format of the deparser's file. Each one gives the reason its code cannot run
in a simulation build.

Cover points
~~~~~~~~~~~~

The cover points are covergroups of ``prs_coverage``
(``dv/parser/top/prs_coverage.sv``), which ``tb_parser`` places once. The
module watches the ports and a few registers and nets inside the parser by
hierarchical name, and samples at the falling clock edge. Values taken from
the PHV port are the ones the PHV sink checks against the model in the same
handshake. Every bin must be hit.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Cover point
     - Bins
     - Sampled
   * - ``cg_phv.cp_cause``
     - The causes of a PHV: none, each of the six alone, WINDOW with SHORT,
       ODD with each of NO_MATCH, DEPTH, WINDOW and SHORT, and UPSTREAM with
       each of NO_MATCH, DEPTH, WINDOW, SHORT and ODD
     - PHV handshake
   * - ``cg_phv.cp_offset``
     - P of 0, of 1 to 254 and of 255
     - PHV handshake
   * - ``cg_input.cp_beats``
     - Packets of one, two, three and four beats, and longer than the window
     - Input tlast beat
   * - ``cg_input.cp_last_keep``
     - A last beat with all lanes, with lanes 0 to n - 1 for n below 64, with
       no lane and with a gap in its tkeep
     - Input tlast beat
   * - ``cg_turn.cp_turn``
     - A window handed to stage 1 on an X turn and on a Y turn
     - Hand-off
   * - ``cg_turn.cp_gen``
     - A packet that samples START.GEN of 0 and of 1
     - Hand-off
   * - ``cg_turn.x_turn_gen``
     - ``cp_turn`` crossed with ``cp_gen``, 4 bins
     - Hand-off
   * - ``cg_stall.cp_phase``
     - A stalled pipeline (``o_advance`` of the output buffer low) in phase 1,
       where an X packet's PHV leaves extraction, and in phase 3, where a Y
       packet's does. A stall can only begin in those phases and the phase
       holds through it, so phases 0 and 2 have no bin
     - Stalled cycle
   * - ``cg_stall.cp_commit_held``
     - A stall in which the TCAM holds its resolved actions, because a
       COMMIT's action was written during the stall
     - Stalled cycle
   * - ``cg_commit.cp_cycle``
     - A COMMIT that meets a lookup on its entry: the first access cycle is
       the lookup's compare cycle, and the action is written in the lookup's
       resolve cycle
     - COMMIT write
   * - ``cg_commit.cp_turn``
     - The lookup that meets the COMMIT belongs to an X packet, and to a Y
       packet
     - COMMIT write
   * - ``cg_commit.x_cycle_turn``
     - ``cp_cycle`` crossed with ``cp_turn``, 4 bins
     - COMMIT write
   * - ``cg_frozen.cp_command``
     - A COMMIT access cycle and a READBACK access cycle while the TCAM
       holds its resolved actions over an earlier COMMIT in the same stall
     - APB access cycle
   * - ``cg_parse.cp_lookups``
     - Headers taken by a parse: none, one, 2 to 9 and ten
     - Leaving stage 5
   * - ``cg_parse.cp_overlap``
     - Two extracted headers whose PHV bytes overlap
     - Leaving stage 5
   * - ``cg_parse.cp_past_phv``
     - An extracted header that runs past PHV byte 223
     - Leaving stage 5
   * - ``cg_parse.cp_lookahead``
     - A taken header of length zero
     - Leaving stage 5
   * - ``cg_parse.cp_marks``
     - No L4 header, an L4 header without an IP header, and an L4 header
       after an IPv4 and after an IPv6 header
     - Leaving stage 5
   * - ``cg_port.cp_input_stall``
     - ``i_s_tvalid`` high with ``o_s_tready`` low
     - Every cycle
   * - ``cg_port.cp_output_held``
     - ``o_m_tvalid`` high with ``i_m_tready`` low
     - Every cycle
   * - ``cg_port.cp_two_buffered``
     - Both entries of the output buffer allocated while ``o_phv_valid`` is
       high and ``i_phv_ready`` low
     - Every cycle
   * - ``cg_port.cp_enable_hold``
     - A beat that waits on the input while CTRL.ENABLE is clear
     - Every cycle
   * - ``cg_port.cp_drain``
     - STATUS.DRAIN set, a packet of the old generation waiting for or doing
       lookups
     - Every cycle
   * - ``cg_port.cp_reset_busy``
     - Reset asserted while a packet is in the block
     - Every cycle

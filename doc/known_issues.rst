Known issues
============

Every test in ``make test`` and every proof in ``make formal`` passes, and no
test or proof is listed here as a known failure. The items below are targets
that are not yet met or not yet measured, checks that are not complete, and
weaknesses found by reading or by the gate-level check. Each has its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the packet pipeline, crossbar and updater not finished
     - ``make pnr`` has laid out the merger, decoder, framer and the tables
       with APB (README layout table). ``gdp_pkt_pipe`` (41,382 cells after
       the flow's synthesis), the crossbar at ``UNIT_SIZE=lanes4`` and the
       updater at ``UNIT_SIZE=ip4sums0`` have no routed result yet, so their
       routed timing, hold at BC and DRC count, and the timing of the stage
       and crossbar gate enables after placement (review finding DR-10), are
       not measured
   * - Packet pipeline timed after clock tree synthesis only
     - The layout run of ``gdp_pkt_pipe`` had -67.5 ps of setup slack at WC
       after clock tree synthesis on one path only, ``i_xbar_idle`` to
       ``o_idle``, because the SDC left 150 ps for about 220 ps of logic.
       The idle budgets are now split along the whole chain, which ends in
       the APB read data flop of the register file. The same database, opened with
       the flow's ``open_cts`` target and timed against the current SDC, has
       732.5 ps on that path and 32.4 ps of worst setup slack at WC. Routed
       timing is not measured, because the run ended with signal 9 in
       detailed routing
   * - Crossbar layout congestion
     - The crossbar at ``UNIT_SIZE=lanes8`` and 40 % utilization was still
       removing global routing overflow after an hour and was stopped. The
       second run uses 4 lanes at 25 % utilization and had not finished
       routing when this list was written
   * - The merger data proof is bounded
     - ``merger_data`` reaches depth 7 in ``make formal``, while
       ``merger_count`` and ``merger_progress`` are k-inductions. A k-induction
       of ``merger_data`` at depth 2, with the ``merger_count`` lemmas as
       assumptions and five trial lemmas on bit 0 of every lane of the watched
       packet's skid tokens, carry register and framer entries, did not finish
       within 400 s with bitwuzla or 300 s with boolector. The solver did not
       answer the induction step, which takes the 512-bit merge, rotation and
       framer buffer from a free state. abc pdr with the ``merger_count``
       lemmas as assumptions was still at frame 5 after 6 minutes. The trial
       lemmas are not part of the harness. Byte placement over longer orderings
       of packets is checked only in simulation, by the concurrent twins and
       the scoreboard
   * - Crossbar, updater, packet pipeline and tables over their budget rows
     - ``make synth`` gives 15,304 um2 for the crossbar (row 11,500), 6,875
       for the updater with its masked sums (row 4,500), 7,236 for
       ``gdp_pkt_pipe`` (row 6,000) and 3,022 for the tables and APB (row
       2,800). The block total of 37,454 um2 meets the 40,000 um2 target
       because the margin row and the smaller units absorb the difference
   * - The gate-level top-level run is short
     - ``make gls`` runs the smoke and known-answer tests on the netlist with
       seed 1 only, because the build takes over an hour. The Verilator copy
       of the flop models has a 10 ps clock-to-Q delay to avoid a race between
       gated and ungated clocks, so the run checks function, not timing
   * - Data outputs are unknown before the first beat in a 4-state simulation
     - ``o_m_tdata`` and ``o_m_tkeep`` come from framer buffer entries without
       reset, so they are X from reset until the first beat is written.
       ``o_m_tvalid`` is low in that time and the specification sets no value
       for them, so silicon is not affected. The reset check of ``make gls``
       checks the control outputs only
   * - A packet without a program can carry X in a 4-state simulation
     - Found by reading, not run. A packet whose program entry was never
       written indexes the emitted bits with unknown slot numbers in the
       field updater. In silicon every emitted bit of such a packet is 0, so
       the result is 0, but in Icarus or a gate-level run ``o_m_tuser`` of
       that packet could show X
   * - Timing before placement is measured on data pins only
     - ``make synth`` falses the path from ``i_rst_n``, because the reset net is
       unbuffered before placement
   * - Coverage builds draw other random values
     - The instrumented binaries of ``make coverage`` can draw other values
       from the same seed than the ``make test`` binaries, so the random tests
       there do not repeat the ``make test`` traffic exactly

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
   * - CI time on an idle machine not measured
     - CI aims at 30 minutes on the 8-core machine. The last ``.ci/run`` here
       shared the machine with a detailed routing and ran with reduced
       parallelism, and it took 42 minutes to the end of its proofs with the
       planted faults still to run (see the README). No run with nothing
       beside it has been timed
   * - Four routed units have no layout with the clock uncertainty
     - Both constraint files set 80 ps of setup and 20 ps of hold uncertainty,
       and the unit SDC charges it at the flop that captures a path (see
       Layout in ``doc/design.rst``). ``gdp_out_framer`` was laid out again
       against it and passes. The routed databases of the merger, the
       decoder, the tables and the updater are not kept between runs, so
       ``make pnr-sta`` cannot time them again, and their rows in the README
       still come from runs before the uncertainty. A new run of the merger
       left 4,227 violations after its first detailed routing pass and was
       stopped in its second pass, so it has no result
   * - No routed layout of the crossbar
     - The release check of ``make pnr`` is not met for ``gdp_hdr_xbar``. At
       ``UNIT_SIZE=lanes8`` and 40 % utilization, global routing was still
       removing overflow after an hour and was stopped. At ``UNIT_SIZE=lanes4``
       and 25 % utilization, global routing ended without overflow, with
       121.0 ps of setup slack at WC, 37.3 ps of hold slack at BC and the X1
       and X2 gate enables at 1,351.7 ps and 247.3 ps (``make pnr-sta
       PNR_STAGE=grt``, SDC before the uncertainty). Its first detailed
       routing pass took 68 minutes and 15.3 GB and left 54,014 violations,
       33,759 of them on M2 (20,604 end-of-line keep-out, 6,005 shorts), and
       was stopped there. The report of that run was not kept. A new run at
       ``lanes4`` was placed: the cells sit at 30 to 38 % of each 12 um square
       of the die with about 3,000 pins each, and ``AO32x1`` is 8,515 of
       about 30,000 cells. That run was stopped in global routing, and a run
       at ``UNIT_SIZE=lanes1`` with one detailed routing pass in synthesis,
       because the packet pipeline's detailed routing needed the memory. So
       no violation report was binned, the cause was not found and no fix was
       tried. These are the crossbar's attempts, and the miss stays listed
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
   * - Data outputs are unknown between beats in a 4-state simulation
     - ``o_m_tdata`` and ``o_m_tkeep`` come from framer buffer entries without
       reset. In the traffic check of ``make gls`` they are X in 29 of 29
       cycles before the first beat and in 170 of 199 cycles without a beat
       after it. ``o_m_tvalid`` is low in those cycles and the specification
       sets no value for them, so silicon is not affected. The gate-level
       checks test the data outputs on beats only
   * - The RTL does not compile in Icarus
     - Icarus 13 stops at the packed struct constant of ``gdp_out_framer``,
       given as a named assignment pattern, and reports 17 elaboration errors
       in ``gdp_apb_regs`` and ``gdp_pkt_pipe`` (variable selects of packed
       struct arrays in constant contexts). The four-state checks therefore
       run on the synthesized netlist only, in ``make gls``
   * - Timing before placement is measured on data pins only
     - ``make synth`` falses the path from ``i_rst_n``, because the reset net is
       unbuffered before placement
   * - Coverage builds draw other random values
     - The instrumented binaries of ``make coverage`` can draw other values
       from the same seed than the ``make test`` binaries, so the random tests
       there do not repeat the ``make test`` traffic exactly

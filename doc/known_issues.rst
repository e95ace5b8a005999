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
   * - Layout of some units not run
     - ``make pnr`` has laid out the units listed in the README's layout
       table. The units missing from that table have no routed timing, no
       hold figure at the fast corner and no DRC count yet. The timing of the
       clock-gate enables after placement (review finding DR-10) is therefore
       measured only for the laid-out units
   * - No top-level test has run on the netlist
     - ``make gls`` builds the smoke and known-answer tests on the ``make
       synth`` netlist in Verilator. That build of about 284,000 cells ran for
       40 minutes without finishing on a loaded machine and was stopped, so no
       top-level test has passed at gate level yet. The reset check from X
       passes on the same netlist
   * - Two merger clock-gate enables are deep
     - The enables of the skid head and carry gates come from the merger's
       output handshake, about 19 cells and 750 ps deep at the slow corner
       before placement, against 120 to 200 ps for the other new gates. They
       have slack in ``make synth`` and are timed after placement only where
       the merger has been laid out
   * - The merger and framer proofs are bounded
     - ``merger_count``, ``merger_data`` and ``merger_progress`` reach depths 8,
       7 and 18 in ``make formal``. abc pdr did not close the count or the
       progress proof within 4 minutes at full width. A k-induction of
       ``merger_count`` at depth 4, with the byte counts left out and 29 trial
       lemmas on the framer buffer, the header queue and the merger's phase
       registers, still failed on ``a_empty_alone``. The lemmas do not yet
       tie the merger's payload phase to its input side, which can already be
       on the next packet, and none relates the merged byte count to the
       tokens in the skid buffer and the carry register. The trial lemmas are
       not part of the harness. The base case at depth 10 did not finish
       within the 300 s limit, so such an induction must close at depth 8 or
       less. Longer orderings of packets are checked only in
       simulation, by the concurrent twins and the scoreboard
   * - Crossbar, updater, packet pipeline and tables over their budget rows
     - ``make synth`` gives 15,304 um2 for the crossbar (row 11,500), 6,891
       for the updater with its masked sums (row 4,500), 7,175 for
       ``gdp_pkt_pipe`` (row 6,000) and 3,035 for the tables and APB (row
       2,800). The block total of 37,374 um2 meets the 40,000 um2 target
       because the margin row and the smaller units absorb the difference
   * - Timing before placement is measured on data pins only
     - ``make synth`` falses the path from ``i_rst_n``, because the reset net is
       unbuffered before placement
   * - Coverage builds draw other random values
     - The instrumented binaries of ``make coverage`` can draw other values
       from the same seed than the ``make test`` binaries, so the random tests
       there do not repeat the ``make test`` traffic exactly

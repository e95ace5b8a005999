Known issues
============

Every test in ``make test`` and every proof in ``make formal`` passes, and no
test or proof is listed here as a known failure. The items below are targets that are not yet met or not yet measured,
and checks that are not built yet. Each has its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The merger and framer proofs are bounded
     - ``merger_count``, ``merger_data`` and ``merger_progress`` reach depths 8,
       7 and 18 in ``make formal``. abc pdr did not close the count or the
       progress proof within 4 minutes at full width, and no induction lemmas
       on the merger's internals have been written.
       Longer orderings of packets are checked only in simulation, by the
       concurrent twins and the scoreboard
   * - No formal cover reaches a table write
     - A passed COMMIT needs all 32 staged slots written after reset, about 70
       cycles, which is beyond a cover run of reasonable length. The write
       properties of ``apb_commit`` are exercised by ``unit/apb`` in
       simulation
   * - ``make pnr`` is not built
     - No layout has been run, so there is no routed timing, no hold check at
       the fast corner and no gate-level simulation of the netlist from X.
       The timing of the stall enables that drive the wide pipeline registers
       (review finding DR-10) is therefore not measured
   * - Crossbar, updater, top registers and tables over their budget rows
     - ``make synth`` gives 15,296 um2 for the crossbar (row 11,500), 6,924
       for the updater (row 4,500), 6,794 for the top's stage registers (row
       6,000) and 2,986 for the tables and APB (row 2,800). The block total
       of 37,309 um2 meets the 40,000 um2 target because the margin row and
       the smaller units absorb the difference
   * - Timing before placement is measured on data pins only
     - ``make synth`` falses the path from ``i_rst_n``, because the reset net is
       unbuffered before placement
   * - Clock gates on the widest registers only
     - The stage registers of the top, the decoder and the updater, the
       crossbar's X1 and X2 registers, the merger's skid entries and carry beat
       and the framer's buffer entries are clock gated. The program capture and
       register file still hold their registers with enable multiplexers

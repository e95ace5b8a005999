Known issues
============

Every test in ``make test`` passes, and no test is listed here as a known
failure. The items below are targets that are not yet met or not yet measured,
and checks that are not built yet. Each has its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make coverage`` is not built
     - Line, branch and cover-point coverage joins the flow in a later release.
       No coverage figure is claimed
   * - ``make formal`` is not built
     - No SymbiYosys proof has been written yet. The ordering, no-loss and
       progress properties are checked only in simulation, as concurrent
       assertions and by the scoreboard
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

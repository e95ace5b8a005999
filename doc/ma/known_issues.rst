Match-action stage known issues
===============================

The items below are targets of the stage not yet met or measured, checks that
are not complete, and weaknesses found by reading or by a test.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Item
     - Figure
     - Reason
   * - Joined tests that keep the testbench's match-action model
     - ``joined/top/rewrite``, ``vxlan``, ``monte_carlo`` and ``full_rate``
     - Their edits, VXLAN encapsulation among them, need more than the four
       operations of one stage. ``full_rate_stage`` runs the full-rate
       traffic through the stage with a 48-beat packet buffer
   * - Routing needs its own parse graph
     - More than four key words for the 5-tuple in the standard graph
     - The standard graph puts Ethernet in 8-bit containers and spreads the
       5-tuple, so the joined route tests use a variant with Ethernet, IPv4
       and the L4 header in 32-bit containers (Route graph in Gerlach-DPRS
       testbench)
   * - Units over their plan rows
     - Ingress 4,535 um2 (row 4,300), key 1,787 (1,300), match 4,540
       (4,000), action 5,055 (3,800), output buffer 1,555 (1,200), register
       file 1,390 (1,000) (``make synth BLOCK=ma``)
     - The block meets its target at 22,552 um2, within the margin and with
       the stateful ALUs under their row
   * - Match unit misses setup at WC
     - 3.1 ps short on ``o_row_rd_entry`` in the better of two runs
       (``make pnr BLOCK=ma UNIT=gdp_ma_match``)
     - The readback entry select fans out from one flop to every bit of the
       output and misses the port's budget of 450 ps after the tree. A
       setup repair margin of 20 ps left it 7.8 ps short. Registering the
       readback entry, or giving the register file less of the cycle, is not
       done
   * - Ingress unit misses setup at WC
     - 108.2 ps short at WC, total negative slack 78,220 ps, routed with no
       DRC violation and 1.0 ps of hold slack at BC (``make pnr
       UNIT=gdp_ma_ingress``)
     - First run on the current configuration, 45,026 cells after layout.
       The failing paths have not been read yet
   * - Action unit has no routed result
     - 10,125 violations at 90 % of its first detailed routing pass
       (``make pnr UNIT=gdp_ma_action``)
     - The run was still going when the last figures were taken.
       ``gdp_ma_action`` is 41,018 cells alone and runs at full size because
       it has no reduced size
   * - Output buffer, stateful ALUs and match unit not laid out again
     - Met, met and 3.1 ps short under the earlier configuration
       (``make pnr UNIT=<unit>``)
     - The layout configuration now allows the platform's hold buffers, and
       these units have not run under it
   * - Clock tree delays of the layout SDC are estimates
     - 300 ps assumed for ``gdp_ma_salu``, 353 ps at WC after its CTS
       (``make pnr BLOCK=ma UNIT=gdp_ma_salu``)
     - They were taken from the deparser's units, and only three units have
       been through CTS. The stateful ALUs' latest flop comes later than the
       figure their neighbours' budgets count from
   * - Hold buffers from the WC hold check
     - 11,094 hold buffers in ``gdp_ma_out``, whose layout has 24,714 cells
       against 9,855 after synthesis (``make pnr BLOCK=ma UNIT=gdp_ma_out``)
     - One SDC serves both corners, so the hold check at WC takes the
       earliest launches of BC, which is pessimistic there. Figures for each
       corner need an SDC for each, which the stock flow does not read. The
       block's area figure comes from ``make synth`` and has none of these
       buffers
   * - Gate-level top-level run leaves out ``hash`` and ran on the earlier
       netlist
     - Six known-answer tests, seed 1 (``make gls BLOCK=ma``)
     - ``hash`` takes about 110,000 cycles, about 2 hours at 16 cycles a
       second on the netlist. The top part ran before the container map
       moved into the package, and the Icarus parts on the current netlist.
       SWAP under traffic, DRAIN, CLEAR and a reset in mid-traffic are not
       run at gate level
   * - One planted fault waived without a formal proof
     - M18 (``make mutants BLOCK=ma``)
     - M18 is waived by an argument from the RTL (the reset value of the
       readback valid register never reaches a register or a port). M19 left
       the table when its line moved out of ``gdp_ma_action.sv`` into
       ``gdp_ma_pkg.sv``
   * - ``ingress_cover`` runs on yices
     - 1 cover of 7 tasks (``make formal BLOCK=ma``)
     - Yices 2.7.0 once answered sat to an unsat query of the deparser's
       merger harness, so a cover it reaches is weaker evidence than one
       reached by bitwuzla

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
     - Ingress 4,535 um2 (row 4,300), key 1,849 (1,300), match 4,540
       (4,000), action 5,055 (3,800), output buffer 1,555 (1,200), register
       file 1,390 (1,000) (``make synth BLOCK=ma``)
     - The block meets its target at 22,614 um2, within the margin and with
       the stateful ALUs under their row
   * - No layout
     - No routed timing, hold or DRC figure (``make pnr``)
     - ``make pnr`` has no configuration for the stage's units
   * - No gate-level check
     - Not run (``make gls``)
     - ``make gls`` has no setting for the stage
   * - Container numbering written three times
     - 3 places
     - The key unit, the action unit and the stateful ALUs each lay out the 96
       containers with their own code (a 128-entry table in the key and action
       units, three groups of 32 in the stateful ALUs). All three follow the
       specification and are tested, but a change must be made in all three
   * - Two planted faults waived without a formal proof
     - M18, M19 (``make mutants BLOCK=ma``)
     - M18 is waived by an argument from the RTL (the reset value of the
       readback valid register never reaches a register or a port), and M19
       because two elaborated netlists were identical apart from source
       attributes, as an eqy run did not finish in 10 minutes

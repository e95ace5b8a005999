Match-action stage known issues
===============================

The items below are targets of the stage that are not yet met or not yet
measured, checks that are not complete, and weaknesses found by reading or by
a test. Each has its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Joined tests that keep the old path
     - ``joined/top/rewrite``, ``vxlan`` and ``monte_carlo`` run with the
       testbench's match-action model in place of the stage, because their
       edits (VXLAN encapsulation among them) need more than the four
       operations of one stage. ``joined/top/full_rate`` stays there too, and
       ``full_rate_stage`` runs the same traffic through the stage with a
       48-beat packet buffer.
   * - Routing needs its own parse graph
     - The parser's standard graph puts Ethernet in 8-bit containers and
       spreads the 5-tuple over more than four key words, so the joined route
       tests use a variant of it with Ethernet, IPv4 and the L4 header moved
       into 32-bit containers (see the joined testbench in
       ``doc/testbench.rst``).
   * - Area rows over their budgets
     - The block meets its target, but the ingress, key, match, action,
       output buffer and register file rows are each over the plan's row (see
       the README), and the stateful ALUs are under theirs.
   * - Timing before placement only
     - ``make synth BLOCK=ma`` times the netlist with ideal clocks and no
       wires. The stage has no ``make pnr`` configuration and no gate-level
       check yet.
   * - Container numbering written three times
     - The key unit, the action unit and the stateful ALUs each lay out the
       96 containers of the PHV with their own code (a 128-entry table in the
       key and action units, three groups of 32 in the stateful ALUs). All
       three follow the specification and are tested, but a change to the
       numbering must be made in three places.
   * - Two planted faults waived without a formal proof
     - M18 is waived by an argument from the RTL (the reset value of the
       readback valid register never reaches a register or a port), and M19
       by two elaborated netlists that were identical apart from source
       attributes, because an eqy run did not finish in 10 minutes.

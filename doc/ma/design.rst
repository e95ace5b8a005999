Gerlach-DPRS match-action stage design
======================================

The stage is a pipeline of slots. A slot is admitted at most every two
cycles and moves one cycle position forward in every cycle in which the
pipeline advances. The ingress keeps the state of every slot in flight as a
vector ``slot[0:8]`` of ``slot_t`` (valid, kind, bank, apply), where
``slot[c]`` describes the slot that is in cycle c of its life. Every unit
reads that vector and does its work for a slot when the slot is at its cycle.

.. code-block:: text

   APB --> gdp_ma_apb_regs (banks, staging, counters)
                |  cfg[2], commands
                v
   PHV --> gdp_ma_ingress --- slot[0:8], PHV copies ---------------------+
             | c1 PHV                                                    |
             v                                                           |
           gdp_ma_key --c3 rows, match key--> gdp_ma_match --c5 action-->|
             | c3 register hashes                                        v
             +-----------------------------> gdp_ma_salu <--c6-- gdp_ma_action
                                                  | c8 outputs     | c8 PHV
                                                  +--------------->+--> gdp_ma_out --> PHV

Cycle schedule
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Cycle
     - Unit
     - Work
   * - 0
     - ingress
     - The slot's PHV is at the head of the input skid. Gateway against the
       slot's bank, ``apply`` set in ``slot[0]``. CNT_IN, CNT_BYPASS and
       INPUT_ERROR events
   * - 1
     - key
     - Four container selects from the skid head (``o_key_phv``), both masks,
       registered
   * - 2
     - key
     - Two CRC-8 row hashes and two CRC-9 register hashes, registered
   * - 3
     - match
     - Both ways read at the row hashes, the bank's valid bits selected and
       registered
   * - 4
     - match
     - Compare with the match key, way priority, default action, registered.
       Hit, miss and DUP_HIT events
   * - 5
     - action
     - Action word of ``{bank, action}`` read, its valid bit registered
   * - 6
     - action, salu
     - Action word out of the RAM. NO_ACTION event. Source A and operand
       container selects from ``o_sel_phv``, destination byte masks. Array
       index by hash or action data, array read
   * - 7
     - salu
     - Word out of the RAM or forwarded, condition, update, output select,
       registered
   * - 8
     - salu, action
     - Write back. Four ALU operations and the metadata operations applied
       to ``o_carry_phv``, and the result pushed into the output buffer
   * - 9
     - out
     - ``o_phv_valid`` set

A register loaded as a slot moves from cycle c to c + 1 holds its value for
cycles c + 1 and c + 2, because the next slot reaches c + 1 two cycles later
at the earliest. Each unit output below is valid in the cycles named and
nowhere else.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Signal
     - Valid in
     - From
   * - ``o_key_phv``
     - 0, 1
     - ingress, the skid head
   * - ``o_match_key``, ``o_reg_hash``
     - 3, 4
     - key
   * - ``o_row_hash``
     - 3
     - key
   * - ``o_action``, ``o_action_data``
     - 5, 6
     - match
   * - ``o_sel_phv``
     - 6, 7
     - ingress
   * - ``o_instr``, ``o_instr_apply``
     - 6
     - action, from the RAM or its hold register. ``o_instr_apply`` is set
       only for a PHV slot with ``apply`` set and a valid action word, and the
       salu checks nothing else
   * - ``o_salu_out``
     - 8
     - salu
   * - ``o_carry_phv``, ``o_carry_meta``
     - 8
     - ingress
   * - ``o_out_valid``, ``o_out_phv``, ``o_out_meta``
     - 8
     - action, pushed when ``advance`` is high

Container map
-------------

The container numbering of the interface specification is coded once, in four
constant functions of ``gdp_ma_pkg``. The key, the action unit and the salu
call them only in localparams, so the map folds to wiring at elaboration and
adds no logic.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Function
     - Result
   * - ``container_bytes(n)``
     - Width of container n in bytes (1, 2 or 4)
   * - ``container_first_byte(n)``
     - PHV byte that holds the most significant byte of container n
   * - ``byte_container(b)``
     - Container that holds PHV byte b
   * - ``byte_significance(b)``
     - Position of PHV byte b in its container, 0 for the least significant

The key and the action unit lay out all 128 container codes as 32-bit values,
zero-extended at the top, with codes 96 to 127 reading zero, and select from
them by code. The action unit also builds its destination byte masks and its
result merge per PHV byte from ``byte_container`` and ``byte_significance``.
The salu slices three groups of 32 containers (8, 16 and 32 bits) and selects
by the low five bits of the code and a range compare.

The functions must be called with constants only. A call with a signal
argument would synthesize the comparisons and arithmetic as logic. The
testbenches and the reference model read the same constants from
``gdp_ma_pkg``. To keep a fault in the map out of the expected values, the
top-level, stateful ALU and model testbenches check each constant against the
numbering of the specification before they run.

Flow control
------------

``gdp_ma_out`` drives ``advance`` from its occupancy register: it is low in a
cycle that begins with two PHVs in the buffer. Every slot register, PHV copy,
RAM read and write back is enabled by it, so a stall freezes the pipeline
whole. A RAM read is issued only in a cycle in which its slot advances out of
the read cycle. Its data is taken from the RAM in the next cycle and copied
into a hold register then, so a slot that stalls in the cycle after its read
uses the hold register from the second cycle on. ``o_instr`` is built that way
from the action RAM.

Only PHV slots push into the output buffer. Register access slots end at
cycle 8.

Forwarding
----------

A slot writes its array word back in the cycle in which it advances out of
cycle 8. The next slot can read the same word in that same cycle, while it
advances out of cycle 6. The salu compares the two indices in that cycle. On a
match it does not issue the read, which would collide with the write on the
RAM, and it marks the slot to take the word from the result register in
cycle 7, where the earlier slot's result still sits. A slot three or more
cycles behind reads after the write and needs nothing.

APB requests
------------

Row COMMIT and READBACK and action READBACK use a request level from the
register file. The match or action unit takes it in the first cycle in which no
slot reads its RAM and pulses its done signal in that cycle. A COMMIT writes
in that cycle. A READBACK issues its read then, and the entry appears on the
read data outputs in the next cycle, where the register file loads the
staging registers. The register file drops the request after the done pulse
and raises ``o_pready`` in the cycle after the write or the load. Action
COMMIT is a single pulse, because the shadow bank is never read by a slot
while DRAIN is clear.

The salu runs the clear sweep and drives ``o_clearing``, which is high from
reset and from the cycle of the ``o_clear`` pulse until the sweep has written
the last word. The ingress admits nothing while it is high.

A register access is held in ``o_ra_req`` while ``o_ra_busy`` is set. The
ingress issues its slot once and remembers that until ``o_ra_busy`` falls. The
salu raises ``o_ra_done`` with the read data from registers in the slot's
first cycle 8, and the register file clears the busy bit at the end of it.

Layout
------

``make synth BLOCK=ma`` gives 135,412 cells, too many to lay out at once, so
``make pnr BLOCK=ma UNIT=<unit>`` takes one unit at a time through the stock
flow, as the deparser's layouts do. Every unit runs from ``syn/pnr/config.mk``
and ``syn/pnr/ma_constraint.sdc`` at 3.125 ns, judged for setup and hold at
WC and BC, with the ``fakeregfile_128x64`` and ``fakeregfile_32x46`` tiles
placed as macros with a halo of 2 um. The SDC gives every port of a unit its
own minimum and maximum delay from what drives or loads it in the stage, and
charges the 80 ps setup and 20 ps hold uncertainty at the capturing flop. Its
clock tree delays are estimates taken from the deparser's units of similar
size. For the stateful ALUs the report of ``make pnr`` also gives the
forwarded update loop and the array read into the update, and it fails if
either is missing.

``make pnr-sta BLOCK=ma UNIT=<unit> PNR_STAGE=floorplan`` times a unit's
floorplan against the same SDC with ideal clocks and no reset paths, and
judges setup only. Each unit was taken through synthesis and floorplan by the
flow's own ``floorplan`` target with the layout configuration, a step that
``make pnr`` runs on its way and no project target runs alone, and timed this
way:

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Unit
     - Cells
     - Setup slack WC at the floorplan (ps)
     - Layout
   * - ``gdp_ma_match``, 12 tiles
     - 11,262
     - 131.0
     - missed after two runs, best 3.1 ps short of setup at WC
   * - ``gdp_ma_salu``, 8 tiles, hold repaired to 30 ps
     - 14,512
     - 111.6
     - met
   * - ``gdp_ma_action``, 10 tiles
     - 41,018
     - 82.3
     - no result yet
   * - ``gdp_ma_ingress``
     - 29,004
     - 295.6
     - 108.2 ps short of setup at WC, first run
   * - ``gdp_ma_key``, hold repaired to 30 ps
     - 15,370
     - 422.8
     - met
   * - ``gdp_ma_out``
     - 9,855
     - 392.3
     - met
   * - ``gdp_ma_apb_regs``
     - 12,169
     - 153.3
     - met

The routed units gave the results below, with no DRC violation and no
unrouted net. The stateful ALUs and the match unit were laid out by ``make pnr
BLOCK=ma UNIT=<unit>`` on the current RTL, unit settings and SDC, before the
layouts were allowed the platform's hold buffers (see Constraints in
Gerlach-DPRS design). The output buffer was laid out under the SDC before its
PHV input and valid output took their current launches, and ``make pnr-sta
BLOCK=ma UNIT=gdp_ma_out`` timed it again against the current one. The key
unit and the register file ran on the current configuration, with the hold
buffers. ``syn/pnr/gdp_ma_key.mk`` repairs the key unit's hold to 30 ps,
because a repair to 10 ps ended 4.0 ps short at BC after routing.

.. list-table::
   :header-rows: 1
   :widths: 20 9 8 9 9 9 9 27

   * - Unit
     - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Detailed routing
   * - ``gdp_ma_out``
     - 24,714
     - 2,742
     - 50.0
     - 8.8
     - 301.1
     - 7.7
     - 42 min, 6.3 GB
   * - ``gdp_ma_salu``
     - 19,589
     - 4,165
     - 11.0
     - 53.0
     - 78.7
     - 23.8
     - 31 min, 7.0 GB
   * - ``gdp_ma_key``
     - 16,468
     - 1,967
     - 16.3
     - 37.9
     - 283.4
     - 5.2
     - 77 min, 5.4 GB
   * - ``gdp_ma_apb_regs``
     - 13,496
     - 1,619
     - 54.4
     - 49.0
     - 275.5
     - 4.7
     - 50 min, 4.4 GB
   * - ``gdp_ma_match``, first run
     - 13,105
     - 4,837
     - -3.1
     - 34.3
     - 156.7
     - 16.2
     - 22 min, 7.0 GB

The output buffer took 11,094 hold buffers, most of them on its 1,792-bit PHV
input, which may change 150 ps after the edge while its flops see the clock
at up to 288 ps at WC (see Constraints in Gerlach-DPRS design). The first
run of the stateful ALUs ended 8.0 ps short of hold at BC on the write pins of
one array tile, whose routed clock came out slower than at the repair, and
``syn/pnr/gdp_ma_salu.mk`` repairs their hold to 30 ps. In the match unit,
the readback entry select from ``rd_row_r`` fans out to every bit of
``o_row_rd_entry`` and misses the port's budget of 450 ps after the tree. The
first run ended 3.1 ps short and the second, with a setup repair margin of
20 ps, 7.8 ps short, on ``o_row_rd_entry[72]`` both times.

After routing, the forwarded update loop of the stateful ALUs has 1,462.9 ps
of setup slack at WC and 61.4 ps of hold slack at BC, the array read into the
update 1,250.8 and 269.9 ps, and the match way read address 1,652.5 ps of
setup slack at WC and 34.1 ps of hold slack at BC. The latest flops came out
at 288 ps at WC in the output buffer, 331 ps in the match unit and 353 ps in
the stateful ALUs, against the 350, 350 and 300 ps that the SDC assumes.

``make synth BLOCK=ma`` times the whole netlist before placement with ideal
clocks and no wires, and its report names the paths below, each with its
worst setup slack at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Path
     - Start
     - Slack (ps)
   * - Forwarded update loop, result register to result register
     - ``u_salu`` result register
     - 2,025
   * - Array read into the update
     - register array tile
     - 1,818
   * - Key container selects
     - ``u_ingress`` skid read pointer
     - 2,355
   * - Action source A selects
     - ``u_action`` action RAM read flag
     - 2,228
   * - Stateful operand selects
     - ``u_action`` action RAM read flag
     - 1,616
   * - Match way read address
     - ``u_regs`` row index
     - 1,868
   * - Register array read address
     - ``u_action`` action RAM read flag
     - 2,309
   * - Action table read address
     - ``u_regs`` action address
     - 1,980

``make synth BLOCK=ma`` gives the area of each unit against its row in the
plan. The rows add up to 20,100 um2, and with a margin of 3,900 um2 they make
the target of 24,000 um2. A ``fakeregfile_128x64`` tile is 275 um2 in its
Liberty file (275.19 um2), so the 20 tiles of the ways and arrays take
5,504 um2.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Unit
     - Area (um2)
     - Plan row (um2)
   * - Ingress, with the input skid and the PHV copies (``gdp_ma_ingress``)
     - 4,535
     - 4,300
   * - Key and hashes (``gdp_ma_key``)
     - 1,787
     - 1,300
   * - Match, with its 12 tiles (``gdp_ma_match``, 1,170 of logic and the
       valid bits)
     - 4,540
     - 4,000
   * - Action, with its 10 tiles (``gdp_ma_action``, 4,230 of logic)
     - 5,055
     - 3,800
   * - Stateful ALUs, with their 8 tiles (``gdp_ma_salu``, 1,392 of logic)
     - 3,691
     - 4,500
   * - Output buffer (``gdp_ma_out``)
     - 1,555
     - 1,200
   * - APB registers and configuration banks (``gdp_ma_apb_regs``)
     - 1,390
     - 1,000

Gate-level checks
-----------------

``make gls BLOCK=ma`` checks the netlist of ``make synth BLOCK=ma`` with the
project's model of ``fakeregfile_128x64`` (``dv/gls``), which reads one cycle
after the address, as its Liberty file times it, and goes unknown after a
cycle without a read and on a read of the row being written. In Icarus it
runs three checks from unknown state. In Verilator it then runs the stage's
known-answer tests on the netlist, without the bound assertions and cover
points, which reach inside the RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Check (``GLS_CHECKS``)
     - What it does
     - Result
   * - ``regfile``
     - The netlist's way, array and action table wrappers on the macro
       models against a memory, 3,000 random cycles each
     - 8,272 of 8,272
   * - ``reset``
     - Four cycles of reset from X and 600 after it, with every control
       output known in every cycle, and APB reads of ID in the first cycle,
       STATUS, an unmapped address (PSLVERR) and STATUS after the sweep
     - 4,234 of 4,234, also with ``+DATA_X``
   * - ``traffic``
     - Bank 1 set up over APB (two rows, two actions, READBACK) and swapped
       in, then two hits, a hit in both ways, three misses, a PHV with the
       error flag, a gateway bypass and a hit on an invalid action, with the
       output held off for 40 cycles, and array words read, written and used
       again, with counters, ERR_STATUS and latency checked against values
       worked out from the specification
     - 112 of 112, no unknown output in 1,047 checked cycles
   * - ``top``
     - ``flow_counter``, ``counter64``, ``count_min``, ``bloom``, ``max`` and
       ``routing``, seed 1 (``hash`` runs with ``GLS_TESTS=hash``)
     - every check passed

The Icarus checks ran on the netlist of the current RTL. The ``top`` check ran
on the netlist before the container map moved into ``gdp_ma_pkg``, and took
about 50 minutes and 3.6 GB, most of it the C++ compile. Neither kind of run
models delays, so they check function and reset, not timing.

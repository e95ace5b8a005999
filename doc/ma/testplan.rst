Gerlach-DPRS match-action stage test plan
=========================================

The match-action stage is checked at two levels. The unit testbenches drive
the match unit and the stateful ALUs through their ports, and check the
reference model on its own. The top-level tests run ``gdp_ma_top`` in
``tb_ma`` against the reference model ``ma_model_pkg``, which is written from
the interface specification. The bench keeps the slot timing of the
specification itself: it admits each PHV and register access into a slot,
moves the slots and the output buffer cycle by cycle, and calls the model for
a PHV in the last cycle its slot spends in cycle 3. Every output PHV is
compared with that prediction, or with the test's own answer where the test
computes one. The bench also records each counter and ERR_STATUS event in the
cycle in which the PHV's slot leaves cycle 0, 4 or 6, so a read of them is
compared in traffic as well. At the end of most tests the counters and
ERR_STATUS are read over APB once the stage is idle and compared with the
model.

Building and running
--------------------

``make test BLOCK=ma`` builds the unit testbenches and ``tb_ma`` into
``$(BUILD)/ma`` and runs the lists ``dv/ma/unit/*/tests.txt`` and
``dv/ma/top/tests.txt``. A unit without a list runs once with seed 1. You can
run one test by hand:

.. code-block:: sh

   build/ma/top/Vtb_ma +TEST=swap_drain +SEED=1 +verilator+rand+reset+2 \
     +verilator+seed+1

``+VERBOSE`` prints every lookup, APB access and output, and ``+NO_TIMING``
turns the cycle checks off. The ``parser_std`` test takes ``+CASES=<dir>``,
which the runner fills from ``dv/tests/cases/parser_std.txt`` when the list
says ``+CASES=@std``.

Every run prints its progress and ends with a line ``N passed, M failed``. A
run fails on any failed check, on no passed check, and when nothing moves for
20,000 cycles while PHVs are outstanding.

Checks in every cycle
---------------------

These checks run in every top-level test:

* At time 0, every register offset, field code, hash generator and
  container map constant that the bench takes from ``gdp_ma_pkg`` equals the
  value of the interface specification.
* ``o_phv_valid`` and ``o_phv_ready`` match the output buffer and input skid
  of the bench timing in every cycle.
* Both PHV ports keep valid and data stable until the transfer is taken, and
  the handshake outputs are known out of reset and low in reset.
* Every APB access gets the PSLVERR that the model gives for the register
  state of its setup cycle, a read returns the value the model knows, and
  each command takes the number of access cycles of the specification. A
  refused access ends in its first access cycle.
* Most accesses carry nonzero address bits 1:0, which must be ignored.
* A row COMMIT never writes in a cycle in which the bench timing has a
  lookup.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 14 66 20

   * - Unit
     - What it checks
     - Runs
   * - ``match``
     - ``gdp_ma_match`` against a row model: hits in either way, both ways
       and neither, the valid bit of each bank, default actions, COMMIT and
       READBACK next to lookups, and lookups held by stalls in cycles 3 to 6.
       Near keys read a row whose stored key differs from theirs in one bit
       of each key field, or in four bits of a field chosen so that both
       keys share the row in that way, and must miss in either way.
       Random slots run without stalls and with 20 % and 60 % stalled cycles
     - directed, 4 random seeds
   * - ``salu``
     - ``gdp_ma_salu`` against the update rules: every condition, update
       kind, carry and output select, both index and operand sources, a
       disabled instruction, the clear sweep, and pairs of PHV and register
       slots on one word with stalls placed in each cycle of the later slot.
       Every run first checks the package's container map against the
       specification
     - directed, 2 stall seeds, 4 random seeds
   * - ``model``
     - ``ma_model_pkg`` against the hash vectors, the known-answer uses of the
       specification, both ways, the gateway, containers of every width and
       of 96 and up, the package's container map, reset values and the
       register rules. Every update kind and condition runs on two or three
       value pairs that no two kinds or conditions agree on, except the codes
       that the specification makes equal, with lo one below, equal to and
       one above the operand, and the Bloom word keeps its other bits under OR
     - 1

Top-level tests
---------------

Known answers
~~~~~~~~~~~~~

These tests check the uses that the specification names. Each test computes
its own expected PHVs and array words.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - What it checks
     - Seeds
   * - ``hash``
     - The hash vectors of the specification and of
       ``ma_hash_vectors.txt``. Then 4,081 keys that differ in one byte, at
       each of the 16 positions, installed alternately in way A and way B,
       all found, and each key's data at its hash in both arrays
     - 1
   * - ``flow_counter``
     - A packet and byte counter per flow (INC and ADD), four flows installed
       and four on the default action
     - 1
   * - ``counter64``
     - 64-bit counters with ADD and INC on lo and CARRY on hi across 2^32,
       indexed from the action data
     - 1
   * - ``count_min``
     - Two sketch rows with GE against a threshold, INC on both outcomes and
       OUT_SEL COND, with key word 3 masked off the register key
     - 1
   * - ``bloom``
     - A Bloom filter of OR with a constant of 1 and OUT_SEL OLD_LO
     - 1
   * - ``max``
     - MAX and MIN trackers in one word of each array
     - 1
   * - ``routing``
     - A lookup on the IPv4 destination with TTL decrement, address bytes
       rewritten, the program replaced and bitmap bits set and cleared
     - 1

Random traffic
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - What it checks
     - Seeds
   * - ``random``
     - Random banks and 16 random actions, rows in way A, way B or both,
       400 PHVs a round with random gaps and output ready, a SWAP in the
       middle of each round, and register accesses, READBACKs and reads
       alongside. READBACKs of committed rows and loaded action words are
       compared whole. Every array word is read back at the end
     - 1 to 6
   * - ``parser_std``
     - PHVs that the parser model makes from the standard graph's packets,
       with a TTL decrement and flow counter on a hit and a Bloom bit on a
       miss
     - 1, 2

Timing and ordering
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - What it checks
     - Seeds
   * - ``same_word``
     - 120 PHVs on one array word at full rate, under output stalls and with
       input gaps, so that every update is forwarded from the slot ahead
     - 1
   * - ``ra_adjacent``
     - A register read or write and a PHV on one word with the PHV's
       handshake from 2 cycles before to 4 cycles after the RA_CMD access
       cycle, so that either goes first
     - 1
   * - ``ra_traffic``
     - Accesses under full-rate input, which wait for 32 admissions and then
       go first, and a read that waits out an output stall
     - 1, 2
   * - ``forward_stall``
     - A register write then a PHV, and a PHV then a register read, on one
       word in adjacent slots, with the output held so that the stall falls
       in each cycle of the later slot from 4 to 7
     - 1, 2
   * - ``commit_live``
     - A COMMIT of the row that one PHV reads, started from 8 cycles before
       to 2 cycles after the PHV, without and with output stalls. The PHV
       must see the old row when its lookup is before the write cycle and the
       new one otherwise
     - 1, 2
   * - ``latency``
     - ``o_phv_valid`` 10 cycles after the handshake for an isolated PHV, 11
       for one a cycle behind another and 10 for one two cycles behind
     - 1
   * - ``throughput``
     - 400 PHVs at one every two cycles in and out
     - 1
   * - ``wire_pace``
     - 100GbE wire pacing with frames of 64 bytes, of mixed length and of
       9,216 bytes, with register accesses alongside. No input stall is
       allowed and accesses must complete
     - 1, 2

Banks, registers and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - What it checks
     - Seeds
   * - ``both_ways``
     - A hit in way B only, in both ways with DUP_HIT, a miss, and way A's
       row dropped from the active bank so that way B takes over
     - 1
   * - ``swap``
     - Six SWAPs under traffic with actions renumbered and MATCH_MASK
       changed, and every PHV marked by the bank of its handshake
     - 1 to 3
   * - ``swap_stall``
     - A SWAP with PHVs held by an output stall. DRAIN must refuse bank
       writes and action COMMITs and take staging writes and READBACKs
     - 1, 2
   * - ``swap_drain``
     - A second and third SWAP while DRAIN is set, so that the held PHVs
       belong to the active bank again, then a RA_CMD refused while an
       access is busy
     - 1
   * - ``swap_skid``
     - Three SWAPs while the output buffer is full, no PHV is in a slot and
       the rest wait in the input skid. DRAIN must be clear when its one skid
       PHV is of the active bank, and set for a skid PHV of the shadow bank,
       older or younger than one of the active bank. A GW_MASK write and an
       action COMMIT must be refused and change nothing until DRAIN clears,
       and every PHV must leave with the mark of its handshake bank
     - 1
   * - ``errors``
     - The error flag, a false gateway, an invalid action on a hit and as the
       default action, key words, operands and destinations of 96 and up,
       the counters and ERR_STATUS, and a GW_VALUE bit outside GW_MASK. The
       invalid words hold an INC, and the words it would reach must stay zero
     - 1, 2
   * - ``err_w1c``
     - Reads and writes of one to ERR_STATUS in every cycle around each
       event. A read shows the bit from the cycle after the event, and an
       event beats a write of one in the same cycle. Then a double hit held
       in cycle 4 by a full output buffer, with DUP_HIT cleared during the
       stall. DUP_HIT and CNT_HIT must rise only after the release
     - 1
   * - ``clear``
     - CLEAR refused with ENABLE set, with ENABLE in the same write, with a
       partial strobe, with PHVs in the stage and during the sweep, then
       taken. An access written during the sweep waits for it
     - 1
   * - ``clear_setup``
     - A PHV accepted in the setup cycle of a CLEAR and one cycle earlier,
       both refusing the CLEAR, then a CLEAR taken
     - 1, 2
   * - ``setup_edge``
     - Writes whose setup cycle decides against their access cycle. Each
       register access register written in the last cycle with RA_BUSY set
       is refused and keeps its value, and a CLEAR whose setup cycle sees
       the last PHV in the output buffer is refused
     - 1
   * - ``reset_first``
     - APB accesses and a PHV in the first cycle after reset, and a CLEAR
       refused while an access is busy
     - 1
   * - ``reset_mid``
     - Reset in traffic, then a PHV and a STATUS read in the first cycle
       after it. Every action word of both banks is read back after the
       reset, with its contents kept and its valid bit clear
     - 1 to 3
   * - ``regs``
     - ID, reset values, a read and a write of every address, strobes,
       read-only, write-only and strobe refusals, row and action READBACK,
       and bank registers that read the shadow bank
     - 1

Formal proofs
-------------

``make formal BLOCK=ma`` runs the proofs listed in ``formal/ma/proofs.txt``
in the way described under Formal proofs in Gerlach-DPRS test plan, with
build folders under ``$(BUILD)/formal/ma``. Each harness in ``formal/ma``
flattens its unit and passes it through ``formalff -declockgate``, and holds
``i_test_enable`` low. Every task starts in reset except ``salu_idle`` and
``salu_cover``. Reset starts the 512-cycle clear sweep of the arrays, so these
two start after a sweep instead, with no slot or access in flight and the
array contents free.

.. list-table::
   :header-rows: 1
   :widths: 14 34 12 16 24

   * - Proof
     - Properties
     - Engine
     - Kind
     - Reduced
   * - ``salu_slots``
     - ``gdp_ma_salu`` matches a sequential model (``gdp_ma_salu_track``)
       that applies every update once and in slot order, with stalls in any
       cycle. Each PHV slot's output, each register access's done flag and
       read data, the tracked array word and the clear sweep follow the
       model, and a tile is never read and written at one address in the
       same cycle. The slot rules (slots two cycles apart, at most one
       register access in flight) are assumed at admission and proved as
       lemmas
     - smtbmc
     - unbounded, k-induction depth 4
     - The array model keeps one word of each array, at an index that the
       solver picks and holds. Every other read, and the read data after a
       cycle without a read, returns free data. The instruction, action data and PHV
       are free but held while a PHV slot waits in cycle 6, the access
       request is held while a register slot samples it, and CLEAR comes
       only when the unit is idle
   * - ``salu_idle``
     - The ``salu_slots`` properties and lemmas, from the first cycle, so
       that a fault shows in a short trace of traffic rather than after the
       sweep
     - smtbmc
     - bounded, depth 14
     - As ``salu_slots``, with the model started from the array contents
   * - ``out_buffer``
     - ``gdp_ma_out`` holds at most two entries, ``o_phv_valid`` is set
       exactly while it holds an entry and ``o_advance`` is low exactly while it
       holds two. A waiting output stays valid and unchanged, and every PHV
       leaves once, in order, with its PHV and metadata unchanged
     - smtbmc
     - unbounded, k-induction depth 3
     - One PHV, picked by the solver, is followed. PHV bit 0 marks it and is
       clear on every other PHV. A PHV refused in cycle 8 is held
   * - ``ingress``
     - ``gdp_ma_ingress`` admits every accepted PHV once and in order, with
       the bank of its handshake, its gateway result and its metadata. Slots
       are never in adjacent cycles, the skid holds at most two PHVs, and no
       admission cycle is left unused while a PHV or an access waits. A
       register access is admitted once, as the read or write requested,
       and at the latest once 32 PHVs have gone ahead of it
     - abc pdr
     - unbounded
     - The PHV data, program, offset and checksum fields are cut to zero,
       and bit 0 of the bitmap is a one-bit tag that marks the followed PHV.
       The register file is a busy flag that rises freely and falls after
       cycle 8 of its slot. The advance, enable, bank, configuration and
       sweep flag are free
   * - ``salu_cover``
     - For each array, two slots on one word with a stall between them and
       the later one a PHV, a PHV update forwarded from the slot ahead, and
       a register read of a non-zero word
     - smtbmc
     - cover, depth 14
     - As ``salu_idle``
   * - ``out_cover``
     - A PHV taken from a full buffer, and the followed PHV taken just after
       the buffer was full with its output stalled
     - smtbmc
     - cover, depth 10
     - As ``out_buffer``
   * - ``ingress_cover``
     - An access admitted after 32 PHVs while a PHV waits, the followed PHV
       waiting behind one other, and the followed PHV reaching cycle 8 in
       bank 1 with its gateway passed
     - smtbmc (yices)
     - cover, depth 72
     - As ``ingress``

The smtbmc tasks run on bitwuzla except ``ingress_cover``, which runs on
yices.

The lemmas name registers inside the units. In ``gdp_ma_salu`` they are
``active_7_r``, ``result_active_r``, ``clearing_r``, ``clear_index_r`` and
``old_word``, and each array's ``hash_r``, the cycle 7 registers of the
instruction, index and operand, ``result_index_r`` and ``result_word_r``. In
``gdp_ma_out`` they are the valid bits and contents of the head and tail
entries. The ingress proof names none.

The properties that name only ports and the observers also stand as
concurrent assertions in bind files under ``dv/ma/sva/``. In simulation the
observers' pick input is tied high, so each one follows the next PHV whenever
it is free, and the stateful ALU observer models both arrays whole.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Bind file
     - Bound into
     - Test builds
   * - ``gdp_ma_salu_sva.sv``
     - ``gdp_ma_salu``
     - ``ma/unit/salu``, ``ma/top``
   * - ``gdp_ma_out_sva.sv``
     - ``gdp_ma_out``
     - ``ma/top``
   * - ``gdp_ma_ingress_sva.sv``
     - ``gdp_ma_ingress``
     - ``ma/top``

The last run of ``make formal BLOCK=ma`` passed all seven tasks.

Coverage
--------

``make coverage BLOCK=ma`` builds the unit testbenches and ``tb_ma`` again
with ``--coverage-line --coverage-user`` into ``$(BUILD)/cov/ma`` and runs the
same lists as ``make test BLOCK=ma``. Each run writes its own data file.
``dv/scripts/coverage.py`` merges them into ``$(BUILD)/cov/ma/merged.dat``,
prints the figures of each file and of the block, and leaves annotated
sources in ``$(BUILD)/cov/ma/annotated``.

.. code-block:: sh

   make coverage BLOCK=ma BUILD=build JOBS=3 BIN_JOBS=1

The figures count the files ``rtl/gdp_ma_*.sv`` and ``rtl/gdp_rf_128x64.sv``.
Points are counted and assertion sections are left out as described under
Coverage in Gerlach-DPRS test plan. The target fails in any of these cases:

* A run fails, or a run writes no data file.
* The block is below 90 % of its lines or below 90 % of its branches.
* A bin of a cover point below was never hit, or a cover point in the data is
  missing from the table below, or the other way round.
* An exclusion matches no point, or matches a point that was hit.

Exclusions
~~~~~~~~~~

The stage's exclusions are in ``dv/ma/coverage/exclusions.txt``, in the
format of the deparser's file. Each one gives the reason its code cannot run
in a simulation build. They are the functions that size localparams at
elaboration and the default arm of a case whose items cover every value.

Cover points
~~~~~~~~~~~~

The cover points are covergroups of ``ma_coverage``
(``dv/ma/top/ma_coverage.sv``), which is bound into ``tb_ma``. Nothing inside
the stage is read. The bench leaves a note for each lookup, APB access,
register access admission, stalled cycle and forwarding pair, with what the
model and the bench timing know of it, and the module samples the notes at
the next rising edge. The port events are sampled at the falling edge. A
lookup here is the model step of a PHV in cycle 3 of its slot. A forwarding
pair is a slot that reads an array word which the slot two cycle positions
ahead of it writes back. Every bin must be hit.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Cover point
     - Bins
     - Sampled
   * - ``cg_lookup.cp_path``
     - Error flag, gateway false, a hit in way A only, in way B only and in
       both ways, and a miss
     - Lookup
   * - ``cg_lookup.cp_action``
     - A valid and an invalid action word on a hit and as the default action
     - Lookup
   * - ``cg_lookup.cp_bank``
     - A PHV of bank 0 and of bank 1
     - Lookup
   * - ``cg_key.cp_select``
     - KEY_SEL words of an 8-bit, a 16-bit and a 32-bit container and of 96
       and up
     - Each key word of a lookup
   * - ``cg_salu.cp_array``
     - Array 0 and array 1
     - Enabled instruction
   * - ``cg_salu.cp_index``
     - INDEX_SRC hash and action data
     - Enabled instruction
   * - ``cg_salu.cp_operand``
     - A container below 96, a container of 96 and up, the action data and
       the constant
     - Enabled instruction
   * - ``cg_salu.cp_condition``
     - Each condition with each result it can give: ALWAYS true, NEVER false,
       and EQ, NE, LT and GE both true and false
     - Enabled instruction
   * - ``cg_salu.cp_lo_kind``
     - The update applied to lo: each of the ten kinds and the unused codes
       10 to 15
     - Enabled instruction
   * - ``cg_salu.cp_hi_kind``
     - The update applied to hi, with the same bins
     - Enabled instruction
   * - ``cg_salu.cp_out_sel``
     - Each output select, with codes 5 to 7 as one bin
     - Enabled instruction
   * - ``cg_alu.cp_op``
     - Each ALU operation, with codes 6 and 7 as one bin
     - Operation of a valid action
   * - ``cg_alu.cp_src_b``
     - Each source B
     - Operation of a valid action
   * - ``cg_alu.x_op_src_b``
     - ``cp_op`` crossed with ``cp_src_b``, 28 bins
     - Operation of a valid action
   * - ``cg_alu.cp_dest``
     - DEST of each width and of 96 and up
     - Operation of a valid action
   * - ``cg_alu.cp_src_a``
     - SRC_A of each width and of 96 and up
     - Operation of a valid action
   * - ``cg_alu.cp_lanes``
     - BYTE_EN enabling all, some and none of the destination's bytes
     - Operation with DEST below 96
   * - ``cg_action.cp_overlap``
     - Two operations writing the same byte
     - Valid action
   * - ``cg_action.cp_prog``
     - The program index kept and replaced
     - Valid action
   * - ``cg_forward.cp_pair``
     - A PHV after a PHV, a PHV after a register write, and a register read
       after a PHV
     - Forwarding pair
   * - ``cg_forward.cp_stall``
     - A pair with no stall and with a stall while the later slot is in
       cycles 4 to 7
     - Forwarding pair
   * - ``cg_forward.x_pair_stall``
     - ``cp_pair`` crossed with ``cp_stall``, 6 bins
     - Forwarding pair
   * - ``cg_forward_stall.cp_position``
     - A stall with the later slot of a pair in cycle 4, 5 and 7. A stall
       starts only as a PHV leaves cycle 8 and holds every slot where it is,
       so the later slot would be in cycle 6 only with a PHV one position
       ahead of the earlier slot, which cannot be
     - Stalled cycle of a pair
   * - ``cg_ra.cp_kind``
     - A register read and a register write
     - Admission of an access
   * - ``cg_ra.cp_slot``
     - An access admitted at a free slot, and one admitted ahead of a
       waiting PHV after 32 admissions
     - Admission of an access
   * - ``cg_ra.x_kind_slot``
     - ``cp_kind`` crossed with ``cp_slot``, 4 bins
     - Admission of an access
   * - ``cg_stall.cp_phv``
     - A PHV slot held in each of the cycles 0 to 7. No slot is held in
       cycle 8, because the PHV that starts a stall has just left it
     - Stalled cycle
   * - ``cg_stall.cp_ra``
     - A register access slot held before cycle 6, in cycle 6 where the word
       is read and in cycle 7 where it is updated
     - Stalled cycle
   * - ``cg_apb_error.cp_reason``
     - PSLVERR for an unmapped read and write, a write to a read-only
       register, a partial strobe on CTRL, on ERR_STATUS and on a command
       register, a bank register write and an action COMMIT during DRAIN, a
       register access register and RA_CMD written while RA_BUSY is set,
       and a refused CLEAR
     - Access with PSLVERR
   * - ``cg_clear.cp_result``
     - CLEAR taken, and refused with ENABLE set, with ENABLE in the same
       write, with a PHV in the stage, with a PHV accepted in its setup
       cycle, with RA_BUSY set and during the sweep
     - CTRL write with CLEAR
   * - ``cg_swap.cp_drain``
     - A SWAP with DRAIN clear and with DRAIN set
     - SWAP taken
   * - ``cg_swap.cp_enable``
     - A SWAP that clears ENABLE and one that keeps it
     - SWAP taken
   * - ``cg_commit.cp_neighbour``
     - A row COMMIT whose row is read by a lookup in the cycle before the
       write cycle, by one in the first access cycle so that the write waits
       a cycle, and by one in the cycle after the write cycle
     - Row COMMIT
   * - ``cg_port.cp_input_held``
     - ``i_phv_valid`` high with ``o_phv_ready`` low
     - Every cycle
   * - ``cg_port.cp_output_held``
     - ``o_phv_valid`` high with ``i_phv_ready`` low
     - Every cycle

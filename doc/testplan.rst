Gerlach-DPRS test plan
======================

The top-level tests run ``gdp_top`` in ``tb_top`` against a transaction-level
reference model written from the interface specification. Every PHV handshake
is predicted in the cycle it happens, with the bank, program and MAX_LEN in
force at that moment. Every output packet is compared byte for byte with the
prediction, in order, together with ``o_m_tuser``. At the end of each test the
counters and ERR_STATUS are read over APB and compared with the counts of the
model.

Building and running
--------------------

You build one binary for all tests from the repository root:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-initial unique \
     --x-assign unique --top-module tb_top -f dv/top/tb.f -Mdir build/top \
     --build-jobs 2

A test is selected with plusargs:

.. code-block:: sh

   build/top/Vtb_top +TEST=random +SEED=3 +verilator+rand+reset+2 +verilator+seed+3

The pcap tests also take ``+CASES=<dir>``, a directory prepared by
``dv/scripts/gdp_scapy.py gen``. The test writes ``output.pcap`` and
``output.txt`` into it, and ``gdp_scapy.py check`` compares them with
``expected.pcap``. The runner expands ``+CASES=@<suite>`` in
``dv/top/tests.txt`` into a fresh case directory.

Every test prints its progress and ends with a line ``N passed, N failed``.
Packets count one each, and register, counter and figure checks count one per
comparison. Any failure, or no pass at all, ends the run with ``$fatal`` and a
non-zero exit status. A test also fails when no output beat is taken for
20,000 cycles while packets are pending.

Test lists
~~~~~~~~~~

Each line of a ``tests.txt`` list gives a test name and its plusargs, and
``#`` starts a comment. The lists of the parser, the stage and the joined
testbench and every unit list have the same form. A line for a known failure
ends with the word ``xfail`` and a Python regular expression, the rest of the
line, that names the failure:

.. code-block:: text

   full_rate +SEED=1 +CASES=@identity +PATH=model xfail parser input stalled in \d+ cycles at wire pacing|parser packet output waited on a full 32-beat buffer in

Such a run counts as a known failure only when the simulation ends with its
summary line and every failed check line (a line that begins with ``FAIL``,
or a simulator ``%Error``) matches the expression. Its ``check`` step then
still runs and must pass. A watchdog, a time-out, a crash and any failed check
that does not match count as failures of ``make test``. A run that passes
counts as an unexpected pass and fails it too.

Checks on every packet
----------------------

Besides the byte comparison, the scoreboard checks three invariants on the
bytes the DUT sent:

* the length is the visible header length plus the payload bytes, cut at
  MAX_LEN;
* every emitted IPv4 header whose slot has its CSUM bit set sums to 0xFFFF;
* a UDP checksum field named by UDP_CSUM is 0x0000 only when C was zero and
  allowed.

The sink checks the AXI4-Stream rules on every beat. A beat that waits must
stay unchanged, every beat but the last has all 64 ``o_m_tkeep`` bits set, and
the last beat has lanes 0 to n - 1 set. The four handshake outputs must be low
in every cycle of reset.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Test
     - What it checks
     - Status
   * - ``smoke``
     - Two programs, eight packets, no gaps, stalls or backpressure
     - Passes
   * - ``kat``
     - Header lengths 0, 42, 64, 128, 192 and 193 (HDR_OVER), payload offsets 0
       and 255, a header ending on a beat boundary, an empty payload, runts
       (also L below 64 * floor(P / 64)), an all-invalid bitmap, push, pop and
       unused slots, zero-length drops, MAX_LEN cuts mid-beat, on the last beat
       and at exactly MAX_LEN, the three malformed ``i_s_tkeep`` cases,
       ``i_s_tuser`` on the last and on other beats, an uncommitted program and
       backpressure on every tlast beat. Real IPv4 and IPv6 UDP packets check
       the rewritten lengths and checksums against hand values and a full UDP
       checksum, with all four zero rules and LEN_WRAP. The RFC 1624 example and
       a published IPv4 header check the checksum arithmetic itself
     - Passes
   * - ``csum_wrap``
     - Real IPv4 and IPv6 UDP packets through the stack program whose IPv4
       header checksum or UDP checksum passes between 0x0000 and 0xFFFF in
       each direction, including a computed zero sent as 0xFFFF and a received
       0xFFFF, and a received zero over IPv6 with TUNNEL clear and set. Each
       output also gets a full IPv4 header sum and, where the datagram leaves
       whole, a full UDP checksum
     - Passes
   * - ``multibeat``
     - Output lengths 1 to 640, so 1 to 10 beats with every last-beat byte
       count, under gaps, stalls and backpressure
     - Passes
   * - ``random``
     - 1,500 packets per seed over 15 random programs that obey the commit
       rules and one uncommitted program, random bitmaps, offsets, payloads up
       to 9,300 bytes, random MAX_LEN, malformed tkeep and tuser, with random
       gaps, stalls and backpressure (seeds 1 to 6). Some programs place IP4A
       above the UDP slot and some use IP4B as the PH slot
     - Passes
   * - ``latency``
     - Cycles from the PHV handshake to the first ``o_m_tvalid`` for P of 0,
       63, 64, 132 and 255 and H of 0, 42, 64 and 192, with the block idle, the
       payload offered and the sink ready. Four more packets each go through
       the IPv4 and the IPv6 stack program and a random program with IPv4 and
       UDP checksum updates and push or pop. All 32 figures must be equal, at
       most 12 and equal to the specified 10
     - Passes, 10 cycles every time
   * - ``zero_idle``
     - Back-to-back packets with H at least P, every input length from 64 to
       9,216 with the growth cycling over 0 to 128, then every growth from 0
       to 128 at 64, 65, 127, 128, 1,514 and 9,216 bytes, then 300 packets of
       64 to 1,514 bytes through the IPv4 and IPv6 stack programs and a random
       program with checksum updates and push or pop. Any idle output cycle
       between the first and the last beat fails, and so does a packet cut at
       the reset MAX_LEN
     - Passes, 0 idle cycles in 704,796 beats, about 110 s
   * - ``reset_mid``
     - Reset in mid-traffic three times, with the neighbour models reset too.
       A PHV and an APB access start in the first cycle after reset, the PHV
       waits for CTRL.ENABLE, the programs are reloaded and every later packet
       matches (seeds 1 and 2)
     - Passes
   * - ``bank_swap``
     - Two different program sets and 24 SWAPs during full-rate traffic with
       and without backpressure. After each SWAP one shadow entry is replaced
       by a different program during traffic, retried until its COMMIT meets a
       PHV handshake, and each retry changes the entry again. READBACK must
       return the new entry, and packets on that program after the next SWAP
       must follow it. At least one PHV handshake must meet a SWAP access cycle
       and at least one COMMIT must meet a PHV handshake (seeds 1 and 2)
     - Passes
   * - ``readback_stall``
     - READBACK, staging and STATUS reads while the sink holds ``i_m_tready``
       low for 60 to 100 cycles with packets in the pipeline, then every packet
       checked. At least one STATUS read must find a packet inside and IDLE
       clear
     - Passes
   * - ``enable_toggle``
     - CTRL.ENABLE cleared and set four times in mid-traffic. No PHV is taken
       while it is clear and every accepted packet finishes
     - Passes
   * - ``regs``
     - Reset values, access types, unmapped and read-only accesses, write-only
       reads, PSTRB on every writable register and command, the MAX_LEN floor,
       two breaks of each commit rule R1 to R5, unused slots exempt from the
       rules, READBACK of a valid and an invalid entry, unused slots with LEN
       0, 65, 100 and 127 read back as ((LEN - 1) mod 64) + 1, SWAP, and each error
       cause once with its sticky bit, its counters, W1C and CNT_CLEAR. A PHV
       handshake and an output tlast are also timed to meet CNT_CLEAR and W1C
       in the same cycle, and the counter must end at 1 and the bit set, as
       the model's own ERR_STATUS predicts
     - Passes
   * - ``pcap``
     - Packets from ``input.pcap`` built by the match-action model, checked
       against the reference model and then by scapy (suites ``directed`` and
       ``payload_sizes``)
     - Passes
   * - ``monte_carlo``
     - One packet through 1,000 chained actions, each output fed back as the
       next input, checked against the reference model and then by scapy
     - Passes

Every register access is also checked as it completes. ``o_pslverr`` must
match the model, a COMMIT write with PSTRB[0] set must take two access cycles,
a READBACK write with PSTRB[0] set three and every other access one (reads of
those registers included), ``o_phv_ready`` must be low in the second READBACK
cycle, and
a read of a register whose value the model knows must return it. A STATUS read
must return IDLE clear when its setup cycle comes at least two cycles after the
PHV handshake of a packet whose tlast beat has not been taken before that
cycle.

Coverage
--------

``make coverage`` builds the unit and top-level testbenches again with
``--coverage-line --coverage-user`` into ``$(BUILD)/cov`` and runs the same
test list as ``make test``, pcap steps included. Each run writes its own data
file, so parallel runs never share one. ``verilator_coverage --write`` merges
them into ``$(BUILD)/cov/merged.dat``, and ``dv/scripts/coverage.py`` prints
the figures of each unit and of the block and leaves annotated sources in
``$(BUILD)/cov/annotated``. Note that the instrumented binaries can draw other
random values from the same seed than the ``make test`` binaries do, so the
random tests do not repeat their ``make test`` traffic exactly.

.. code-block:: sh

   make coverage BUILD=build JOBS=2

The target fails in any of these cases:

* A test fails, or a run writes no data file.
* The block is below 90 % of its lines or below 90 % of its branches.
* A bin of a cover point below was never hit, or a cover point in the data is
  missing from the table below, or the other way round.
* An exclusion matches no point, or matches a point that was hit.

How figures are counted
~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 writes two point types for ``--coverage-line``, ``line`` and
``branch``. Each point carries a comment. The comment ``block`` marks a run of
statements, and ``if``, ``else``, ``elsif``, ``case``, ``cond_then`` and
``cond_else`` mark one arm of an if/else, a case item or one side of a
conditional operator. Verilator gives some arms the type ``line``, for
example the arms of an if/else chain, so the script goes by the comment and
not by the type.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Figure
     - Counted over
     - Hit when
   * - Branches
     - Every arm point, whatever its type
     - Its count is above zero
   * - Lines
     - Every source line that a point lists in its line set (the ``S`` field,
       which ``--annotate-points`` shows)
     - Any point that lists it has a count above zero

A point is identified by file, line, column, type and comment, and its count
is the sum over every instance in every run. A module placed several times
therefore counts once, and the unit and top-level tests add up. Only files
under ``rtl/`` are counted. A unit is one file, and the block figure is the sum
of the hit and total counts over every file. Code that the simulation build
does not elaborate, such as the ``GDP_ASAP7`` branches and generate branches
that are not taken, has no point and does not count.

Exclusions
~~~~~~~~~~

Points on lines inside an ```ifndef SYNTHESIS`` section are excluded as
assertion code. The script finds the sections in the source on every run.

Every other exclusion is one line of ``dv/coverage/exclusions.txt``:

.. code-block:: text

   file | source text | kind | reason

The source text must appear in the source line of the point, with runs of
white space taken as one space. The kind is ``all`` for every point reported
on a matching line, one arm comment for those arms only, or ``function`` for
every point from a matching line to its ``endfunction``. An exclusion is keyed
on text and not on a line number, so it follows the code through edits that
keep the text. Only code that cannot be reached may be excluded, and the
reason must say why in terms you can check against the RTL. Because the target
fails on an exclusion that matches a hit point, a reason that stops being true
shows up on the next run.

Cover points
~~~~~~~~~~~~

The cover points are covergroups of ``gdp_coverage`` in
``dv/top/gdp_tb_pkg.sv``. Their hit counts come from the merged data file,
because ``get_coverage()`` returns 0 in Verilator. Every bin must be hit. The
packet points are sampled once per PHV handshake from the reference model's
prediction, before the scoreboard takes it. The port points are sampled at
the falling clock edge in any cycle with one of their events.

L is the input packet length, P the payload offset and H the total header
length, as in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Cover point
     - Bins
     - Sampled
   * - ``cg_packet.cp_lane``
     - P mod 64, one bin for each of the 64 values
     - PHV handshake
   * - ``cg_packet.cp_beats``
     - Header beats of a packet that sends at least one beat: none (H = 0,
       the packet sends payload beats only), one, two and three, with H cut
       at 192
     - PHV handshake
   * - ``cg_packet.x_lane_beats``
     - ``cp_lane`` crossed with ``cp_beats``, 256 bins
     - PHV handshake
   * - ``cg_packet.cp_hdr_len``
     - H of 0, 64, 128 and 192
     - PHV handshake
   * - ``cg_packet.cp_hdr_on_beat``
     - H of 64, 128 or 192 followed by at least one payload byte, so the
       header stack ends exactly on a beat boundary
     - PHV handshake
   * - ``cg_packet.cp_payload``
     - L - P of 0, of 1, and of a whole number of beats above zero
     - PHV handshake
   * - ``cg_packet.cp_growth``
     - H - P below 0, of 0, of 1 to 127 and of 128, for a packet whose
       program is valid
     - PHV handshake
   * - ``cg_packet.cp_cause``
     - Each of the eight error causes alone, and any two at once, as the
       model predicts them
     - PHV handshake
   * - ``cg_packet.cp_all_invalid``
     - A bitmap of 0 with a valid program
     - PHV handshake
   * - ``cg_packet.cp_max_len_cut``
     - TRUNC with MAX_LEN a multiple of 64 (cut on a beat boundary), and with
       any other MAX_LEN (cut inside a beat)
     - PHV handshake
   * - ``cg_packet.cp_bank_mix``
     - A PHV handshake on one bank while a packet of the other bank still
       waits for its output, which only a SWAP in traffic allows
     - PHV handshake
   * - ``cg_checksum.cp_field``
     - A rewrite of an IPv4 header checksum and of a UDP checksum, as
       defined below
     - PHV handshake
   * - ``cg_checksum.cp_crossing``
     - An upward and a downward crossing, as defined below
     - PHV handshake
   * - ``cg_checksum.x_field_crossing``
     - ``cp_field`` crossed with ``cp_crossing``, 4 bins
     - PHV handshake
   * - ``cg_ipv6_zero.cp_tunnel``
     - A UDP checksum update with C = 0x0000 and PH_IPV6 set, with TUNNEL
       clear and with TUNNEL set
     - PHV handshake
   * - ``cg_port.cp_tlast_held``
     - ``o_m_tvalid`` and ``o_m_tlast`` high with ``i_m_tready`` low
     - Ports
   * - ``cg_port.cp_readback_phv``
     - The second access cycle of a READBACK with ``i_pstrb[0]`` set, while
       ``i_phv_valid`` is high, so a PHV waits at the head of the PHV port
     - Ports
   * - ``cg_port.cp_readback_out``
     - The same READBACK cycle while an output beat waits (``o_m_tvalid``
       high, ``i_m_tready`` low)
     - Ports
   * - ``cg_port.cp_commit_phv``
     - The second access cycle of a COMMIT with ``i_pstrb[0]`` set, which
       writes the table, in the same cycle as a PHV handshake
     - Ports

RFC 1624 (Computation of the Internet Checksum via Incremental Update),
section 3, points out that ones-complement arithmetic has two zeros, 0x0000
and 0xFFFF, and that an update must move between them correctly. The
checksum points look at the field before the update (old) and as the model
sends it (new). For the UDP checksum, old is C and the point is sampled only
when C is not zero. For an IPv4 header checksum, old is the PHV value and the
point is sampled only when the header as received sums to 0xFFFF, because
only then is the rewrite an incremental update. The crossing follows the
shorter way round the 16-bit circle from old to new.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Crossing
     - Condition
     - Example
   * - Upward
     - new < old and old - new > 0x8000, so the way passes from 0xFFFF to
       0x0000
     - 0xFFFE to 0x0002
   * - Downward
     - new > old and new - old > 0x8000, so the way passes from 0x0000 to
       0xFFFF
     - 0x0010 to 0xFFFF, a computed zero sent as 0xFFFF

The test ``csum_wrap`` hits all four crossings with directed packets. Random
traffic hits the UDP ones as well, because there C and m are random.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof listed in ``formal/proofs.txt``,
``JOBS`` at a time, with build folders under ``$(BUILD)/formal``. Each proof prints its name, engine, kind, depth, result
and run time as it ends. The target fails on any result other than PASS, so a
counterexample, an undecided induction, an error or a time-out stops it. A
proof marked ``xfail`` in the list counts as a known failure only when it
ends with a counterexample, and it is then listed in Known issues.
Every task carries its own ``timeout`` in its ``.sby`` file.

Each harness in ``formal/`` instantiates the units, models their neighbours
with assumptions and states its properties as immediate assertions, because
Yosys takes no SVA implication or sequence through ``read_slang``. The design
is read with ``read_slang -D GDP_FORMAL``, which also defines ``SYNTHESIS``,
so the units' own concurrent assertions are not part of the proofs. A unit
with a clock gate is flattened and passed through ``formalff -declockgate``,
which clocks the gated registers from ``i_clk`` with the gate's enable as a
load enable. The harness holds ``i_test_enable`` low, because scan shift is
not functional operation. The reset is asserted in the first cycle of every
trace.

The observers in ``dv/sva/*_track.sv`` count handshakes and follow one packet,
entry or slot that the solver picks. Simulation and the proofs share them,
together with the comparisons that a proof and its twin both make, such as the
staged-slot and written-word checks of the register file. In a proof the pick
is a free input, and in simulation every item is picked while none is
followed.

The deparser's smtbmc engines use bitwuzla. Yices is not used for them,
because yices 2.7.0 answered sat to an unsat bit-vector query from the merger
harness (a 64-bit ``k & (k + 1)`` over a byte-enable mask).

.. list-table::
   :header-rows: 1
   :widths: 14 34 12 16 24

   * - Proof
     - Properties
     - Engine
     - Kind
     - Reduced
   * - ``fifo_full``
     - In ``gdp_fifo`` the n-th pop returns the n-th push, and ``o_level``,
       ``o_empty`` and ``o_full`` match the handshake count
     - smtbmc
     - unbounded, k-induction depth 3
     - None, 16 entries of 2 bits as in the merger
   * - ``fifo_odd``
     - The same properties on 5 entries of 3 bits, so the address wraps short
       of a power of two
     - abc pdr
     - unbounded
     - Size
   * - ``xbar_beats``
     - ``gdp_hdr_xbar`` sends one beat for H of 0 to 64 and ``ceil(H/64)`` above,
       with ``first`` on the first beat only, ``last`` on the last beat only
       and the head's control on every beat. A head is taken only with its
       last beat and never without a head, and a waiting beat is held with
       its data
     - abc pdr
     - unbounded
     - The gathered data is not checked against the PHV. The map fields
       other than ``hdr_len`` are free
   * - ``apb_commit``
     - ``gdp_apb_regs`` raises ``o_pready`` by the third access cycle. It
       writes the table only in the second cycle of a COMMIT with
       ``i_pstrb[0]`` that ends without error, into the shadow bank, at the
       program number written, with a word equal to the staged program, and
       only when the staged program passes rules R1 to R5
     - smtbmc
     - unbounded, k-induction depth 8
     - One staged slot is followed, picked by the solver. ``i_rb_prog`` is
       free
   * - ``table_bank``
     - With ``gdp_apb_regs`` and ``gdp_prog_table``, the word that a packet
       sees on ``o_prog`` from the cycle after its PHV handshake until the next
       handshake is the entry of the bank active at its handshake, with SWAP,
       COMMIT and READBACK in any cycle
     - smtbmc
     - unbounded, k-induction depth 5
     - Program reads are addressed as in ``gdp_top``
   * - ``merger_count``
     - With ``gdp_payload_merger`` and ``gdp_out_framer``, per packet and in
       order, the merged bytes are H + max(L - P, 0) and the bytes sent are
       that cut at MAX_LEN, an empty packet is dropped, every beat but the last is
       full and the last has lanes 0 to n - 1. A zero-byte merger beat and a
       drop never come in the middle of a packet
     - smtbmc
     - unbounded, k-induction depth 3
     - At most 2 packets announced and not yet through their header, input
       packets of at most 3 beats, last-beat byte enables on lanes 0 to n - 1,
       one MAX_LEN per run
   * - ``merger_data``
     - Every byte of a packet's output beats is the header byte or payload
       byte that the specification puts there
     - smtbmc
     - bounded, depth 7
     - As ``merger_count``. Data carries one marked header byte and one marked
       payload byte in bit 0 and zero elsewhere. P, H and the last-beat byte
       count are multiples of 16 (the count 16, 32, 48 or 64). The task also
       checks the ``merger_count`` properties and lemmas to the same depth
   * - ``merger_progress``
     - A beat moves from the merger to the framer or out of the block, or an
       empty packet is dropped, within 8 cycles counted while the header
       source and the payload source both offer and the sink was ready in one
       of the last 3 cycles
     - smtbmc
     - unbounded, k-induction depth 10, with the lemmas of
       ``merger_prog_lemmas`` as assumptions
     - At most 4 packets announced and not yet through their header, input
       packets of at most 8 beats, last-beat byte enables on lanes 0 to n - 1,
       one MAX_LEN per run
   * - ``merger_prog_lemmas``
     - The ``merger_count`` properties and lemmas in the ``merger_progress``
       harness
     - smtbmc
     - unbounded, k-induction depth 3
     - As ``merger_progress``
   * - ``apb_write``
     - A COMMIT that passes rules R1 to R5 and writes the table entry is
       reachable
     - smtbmc
     - cover, depth 69 (steps 0 to 68), step 68 only
     - The master writes the 32 staged slots in order and then the COMMIT.
       Data, strobes and idle cycles are free
   * - ``fifo_cover``, ``xbar_cover``, ``apb_cover``, ``table_cover``,
       ``merger_cover``
     - Cover statements that show the assumptions leave the checked cases
       reachable: a full FIFO, a three-beat header, a refused COMMIT, a second
       SWAP, a packet read in a SWAP cycle and held over a READBACK, packets
       checked, cut and dropped
     - smtbmc
     - cover, depth 8 to 14
     - As the matching proof

``merger_data`` is bounded, for the reasons given in Known issues.
``merger_progress`` turns every lemma into an assumption and keeps
``a_out_progress`` as its only assertion. This is sound because
``merger_prog_lemmas`` proves the same lemmas on the same harness with the same
parameters, and ``make formal`` fails unless both pass.

A passed COMMIT needs all 32 staged slots written after reset, so ``apb_write``
first reaches it in step 68. The task checks that step only (``skip 68``),
because proving the earlier steps unreachable takes longer than finding the
trace. It also has the master write the slots in order, because with a free
order the solver did not find the trace within the 240 s limit.

The induction lemmas name a few registers inside the units:
``wr_addr_r``, ``rd_addr_r`` and ``mem_r`` of ``gdp_fifo``, ``stage_slot_r``
and ``stage_policy_r`` of ``gdp_apb_regs``, and ``pkt_read_r``,
``capture_r`` and the model array and read register of ``gdp_rf_1r1w`` in
``gdp_prog_table``. ``table_bank`` also takes its expected word from that
array. ``apb_commit`` and ``table_bank`` also tie the registered response of
``gdp_apb_regs`` (``pready_r``, ``commit_write_r``, ``readback_read_r`` and
``readback_load_r``) to the phase of the access, because without that an
induction step can start in a plain access with ``o_pready`` low. These
response lemmas, the APB master assumptions and the register file instance
are written once, in ``formal/gdp_apb_port_formal.sv``, which both harnesses
instantiate.
Each lemma is an assertion that is proved with the rest.

The ``merger_count`` lemmas follow every packet through the open-packet
counters of ``gdp_merger_framer_track`` (header, input, merger output and
block output), and the watched packet through the byte counts and the
packets ahead of it on each side. They name these registers:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - Registers
   * - ``gdp_payload_merger``
     - ``skid_level_r``, the ``first``, ``last`` and ``count`` fields of
       ``skid_head_r`` and ``skid_second_r``, ``in_active_r``, ``drop_r``,
       ``started_r``, ``s_tready_r``, ``active_r``, ``hdr_phase_r``,
       ``hdr_index_r``, ``lead_r``, ``ended_r``, ``ctrl_r`` and
       ``carry_count_r``, and the offset queue's ``gdp_fifo`` registers
   * - ``gdp_out_framer``
     - ``first_r``, ``discard_r``, ``room_r``, ``fill_r``, ``wr_ptr_r``,
       ``rd_ptr_r``, ``tvalid_r`` and the ``last``, ``drop``, ``count`` and
       ``err.trunc`` fields of the two buffer entries
   * - ``gdp_merger_framer_track``
     - The open-packet counters, the counts of packets ahead of the watched
       one, its done flags and its header, input, merged and sent byte counts

The lemmas that carry the proof say that the packets finished on the input and
not at the merger output are those with a last token in the skid buffer, plus
one while ``ended_r`` is set, and that the watched packet's skid tokens and
carry hold the counts that its input byte count implies. The number of tokens
that the merger has taken for the watched packet is then its merged byte count
over 64, less the beats that carry header only, so the byte count of its last
beat follows. On the framer side, the sent byte count plus the watched packet's
buffer entries equals its merged byte count cut at MAX_LEN, and ``room_r`` is
MAX_LEN less the merged byte count. Seven lemmas concern only the harness's own
models of the header source and the payload source (``a_level_range``,
``a_hdr_open``, ``a_queue_len``, ``a_hdr_index_range``, ``a_watch_queue``,
``a_input_beats`` and ``a_watch_limit``) and have no twin.

Every property and every lemma that names the design also stands as a
concurrent assertion in a bind file under ``dv/sva/``, with the same name, and
runs in Verilator under ``make test``. A merger twin that reads the header
control does so only while ``i_hdr_valid`` is high, because the header source
in ``gdp_top`` presents no control between beats, and it takes MAX_LEN from
the observer's sample at the first merged beat, because ``gdp_top`` lets
MAX_LEN change between packets.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Bind file
     - Bound into
     - Test builds
   * - ``gdp_fifo_sva.sv``
     - ``gdp_fifo``
     - ``unit/merger``, ``top``
   * - ``gdp_hdr_xbar_sva.sv``
     - ``gdp_hdr_xbar``
     - ``unit/xbar``, ``top``
   * - ``gdp_apb_regs_sva.sv``
     - ``gdp_apb_regs``
     - ``unit/apb``, ``top``
   * - ``gdp_prog_table_sva.sv``
     - ``gdp_top``
     - ``top``
   * - ``gdp_merger_framer_sva.sv``
     - ``gdp_top``
     - ``top``

In simulation the merger twin checks one header byte and one payload byte of
each followed packet against the bytes recorded at their input handshakes,
where the proof checks every lane against the marked bytes.

The last run of ``make formal BLOCK=deparser JOBS=1`` (on 8 cores shared with
other runs) gave the results below, about 6.8 minutes in all.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20

   * - Proof
     - Result
     - Time (s)
   * - ``fifo_full``
     - PASS
     - 0.7
   * - ``fifo_odd``
     - PASS
     - 7.4
   * - ``fifo_cover``
     - PASS
     - 0.5
   * - ``xbar_beats``
     - PASS
     - 143.6
   * - ``xbar_cover``
     - PASS
     - 31.5
   * - ``apb_commit``
     - PASS
     - 21.3
   * - ``apb_cover``
     - PASS
     - 12.9
   * - ``apb_write``
     - PASS
     - 56.1
   * - ``table_bank``
     - PASS
     - 7.8
   * - ``table_cover``
     - PASS
     - 2.5
   * - ``merger_count``
     - PASS
     - 9.7
   * - ``merger_data``
     - PASS
     - 79.5
   * - ``merger_prog_lemmas``
     - PASS
     - 8.1
   * - ``merger_progress``
     - PASS
     - 9.4
   * - ``merger_cover``
     - PASS
     - 18.2

Choices made where the specification is open
--------------------------------------------

* Random programs keep the slots that the policy writes (IP4A, IP4B, the UDP
  slot and everything above it, and the PH slot) in separate PHV regions,
  because the order of two field writes to the same PHV byte is not defined.
* A slot cut by the 192-byte header limit still counts as emitted for growth
  and for m'.
* Lanes of ``o_m_tdata`` with ``o_m_tkeep`` low must stay unchanged while a beat
  waits, as AXI4-Stream asks of the whole beat.
* The access length is not checked for a read of COMMIT or READBACK, or for a
  write to either without ``i_pstrb[0]``.
* STATUS.IDLE is checked clear only while a packet with output is known to be
  inside, and set only once both sources are empty. A read whose setup cycle
  follows a PHV handshake by one cycle may see either value, because IDLE can
  reach the register a cycle after the event. A packet with no output bytes
  leaves at a point that the ports do not show, so it never makes IDLE
  known.
* In ``monte_carlo`` an output of zero bytes ends the chain with a failure,
  because there is no packet to feed back.

Match-action stage design review
================================

The stage's plan was reviewed before any design work, and the review had the
requirements, the plan, and the deparser's and parser's specifications for the
neighbouring ports. Each finding below comes with the case that broke the
plan, the fix that the design carries, and the test or run that covers it.
Rows MA-1 and on were found while the stage was designed and tested, and LR-1
and LR-2 in a review of the layout constraints and the sign-off checks. Test names
are runs of ``make test``: ``ma/top/<test>`` from ``dv/ma/top/tests.txt`` and
``ma/unit/<unit>`` from ``dv/ma/unit``.

.. list-table::
   :header-rows: 1
   :widths: 7 28 8 27 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MR-1
     - The 256 hosts of one /24 in key bytes 4 to 7, so only key byte 7
       differs. The low 8 bits of CRC-32 reach 128 rows there and those of
       CRC-32C 32 rows, so at most 160 of 256 keys can be placed, and the
       register arrays alias the same way. Tests that take their indices from
       the same CRCs cannot see it
     - high
     - Each index is a CRC whose degree equals the index width (CRC-8 with
       0x07 and 0x1D for the ways, degree 9 with 0x011 and 0x111 for the
       arrays), which is one to one on every byte of the key
     - ``ma/top/hash`` (4,081 keys that differ in one byte, at each of the 16
       positions, installed and all found), ``ma/unit/model`` and
       ``ma/top/hash`` against ``dv/tests/cases/ma_hash_vectors.txt``, which
       ``dv/ma/scripts/ma_crc.py`` writes with the crcmod package
   * - MR-2
     - Bank 1 renumbers actions and row R holds action 1. SWAP first sends R's
       traffic to the wrong next hop, and rewriting R first sends bank-0 PHVs
       to bank 0's action 2. A MATCH_MASK change makes every PHV miss for about
       22 us after the SWAP
     - medium
     - One valid bit per bank on each row, and a lookup hits only on rows
       valid in its PHV's bank. Bank-wide changes commit new rows valid in the
       shadow bank only, SWAP, and clear the old rows after DRAIN
     - ``ma/top/swap`` (three seeds: actions renumbered and MATCH_MASK and
       KEY_SEL changed under traffic, every PHV compared with the model of the
       bank it sampled)
   * - MR-3
     - A per-flow packet and byte counter wants lo += 1 and hi += 1,500 from
       one operand, and a count-min threshold test wants lo >= T and lo += 1.
       One operand per instruction serves neither
     - medium
     - Update kinds INC and, for hi, CARRY, and separate updates for a true
       and a false condition
     - ``ma/top/flow_counter``, ``ma/top/counter64`` (across 2^32),
       ``ma/top/count_min``, ``ma/unit/salu``
   * - MR-4
     - Seven PHV copies, the output buffer, ten container selects and the
       action unit's PHV write merge cost more than their rows, and the merge
       had no row
     - medium
     - Rows re-costed with the flops kept off ``DFFHQx4``, the selects and
       the merge counted, the margin cut to 3,900 um2. The target stays under
       24,000 um2
     - ``make synth BLOCK=ma``, area by unit under Layout in Gerlach-DPRS
       match-action stage design
   * - MR-5
     - Output stalled from cycle 100, P1 and P2 accepted at 100 and 101, SWAP
       at 150: P1 and P2 are admitted after the SWAP and use the new bank. A
       free-running slot grid admits an idle stage's PHV one or two cycles
       after its handshake
     - medium
     - The bank is sampled at the handshake and carried in the skid entry. The
       slot rhythm starts from the first PHV that finds the stage idle, so the
       latency is fixed from the handshake
     - ``ma/top/swap_stall``, ``ma/top/swap_skid`` (PHVs held in the skid
       across three SWAPs leave with their handshake bank's mark),
       ``ma/top/latency`` (10 cycles alone, 11 and 10 for a PHV one and two
       cycles behind another)
   * - MR-6
     - A register write in the first cycles after reset is overwritten by the
       clear sweep, and its write back meets the sweep on the one write port
     - low
     - Register accesses are held while the sweep runs, and CLEAR is refused
       while an access is busy
     - ``ma/top/reset_first``, ``ma/top/clear``
   * - MR-7
     - With the output stalled and PHVs in the stage, a register read never
       completes, so software that reads counters before enabling the next
       block waits for ever
     - low
     - The specification states that an access completes in cycle 8 of its
       slot, which needs the pipeline to advance
     - ``ma/top/ra_traffic`` (a read waiting out an output stall and
       completing after it)
   * - MR-8
     - An address or port rewrite on a TCP packet, or any rewrite under an emit
       program without the UDP update, leaves a wrong checksum
     - low
     - The specification states that only the deparser updates checksums,
       the IPv4 header checksums and the UDP checksum
     - The specification's Checksums section, and ``joined/top/route``, where
       tshark checks the IPv4 and UDP checksums of packets whose TTL and
       Ethernet addresses the stage rewrote
   * - MA-1
     - Both packages named their slot type ``slot_t``. The top imported both,
       so slang stopped and Verilator took the deparser's 21-bit emit slot for
       the stage's 5-bit slot vector
     - medium
     - The stage's top and units import the shared widths by name
     - ``make lint BLOCK=ma``
   * - MA-2
     - CTRL.ENABLE cleared by one APB write, CLEAR in the next: a PHV is
       accepted in the CLEAR's setup cycle, because the input ready follows
       ENABLE a cycle late, while the stage still reads idle. The PHV is
       admitted at the end of that cycle and reads and updates its array word
       while the sweep clears it, so its update is lost
     - medium
     - A PHV counts against STATUS.IDLE from its handshake, so that CLEAR is
       refused. A first fix, which held such a PHV in the skid from the CLEAR
       pulse on, came a cycle too late and failed the test below
     - ``ma/top/clear_setup`` (a PHV accepted in the CLEAR's setup cycle and
       one cycle earlier, both refusing the CLEAR, then a CLEAR taken)
   * - MA-3
     - In the first cycle of reset the COMMIT registers are still unknown and
       can write a match row or an action word, which reset keeps
     - low
     - The way and table writes are held off while reset is asserted
     - ``ma/top/random`` seeds 4 and 5, whose random initial state tripped the
       table's read-write collision check before the fix
   * - MA-4
     - A counter and ERR_STATUS were specified to include a PHV from the cycle
       its output valid rises, but the events are counted in cycles 0, 4 and
       6, and the cycle in which a write of one meets an event was left open
     - low
     - The specification names the cycle of each event and says that an event
       beats a write of one in the same cycle
     - ``ma/top/err_w1c`` (a read and a write of one swept over every cycle
       around each event), ``ma/top/errors``, ``ma/top/regs``
   * - LR-1
     - Hold at a unit boundary is checked only against a launch from the
       capturing unit's own tree. The unit SDC launched every input from that
       unit's latest tree, also for hold, and gave outputs a hold requirement
       that cannot fail. A launch from a shallow tree was not timed against a
       deeper capture
     - high
     - Minimum delays count from the ideal edge. An input takes the earliest
       BC tree of the units that can launch it, and each output must hold
       until the same time, so both ends of a boundary are checked. Every
       block port holds for 130 ps, as the interface specification states
     - ``make pnr BLOCK=ma UNIT=<unit>`` of each unit laid out, with setup and
       hold judged at both corners (results under Layout in the design
       document)
   * - LR-2
     - ``make pnr`` fails a run only on WC setup and BC hold, so a negative
       hold slack at WC is printed and passes
     - medium
     - The report judges setup and hold at WC and BC, for the whole unit, the
       clock gate enables and the named paths
     - ``make pnr BLOCK=ma``, ``make pnr-sta BLOCK=ma``

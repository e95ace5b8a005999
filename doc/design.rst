Gerlach-DPRS design
===================

The block has two pipelines. The packet pipeline takes one PHV per cycle,
reads its program, decodes the slots, computes the field updates and ends in a
head register. The beat pipeline turns the packet at the head into header
beats, joins them with the payload and frames the output stream. What you see
at the ports and registers is specified in ``interface.rst``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Job
   * - ``gdp_top``
     - Ports and the wiring between the units, with no logic of its own
   * - ``gdp_pkt_pipe``
     - The PHV and metadata stage registers p1 to p7 with their valid bits,
       the pipeline advance and PHV ready, the patch write into the PHV, the
       control that rides with the first header beat
   * - ``gdp_apb_regs``
     - APB4 register file, staging buffer, commit rule check, readback, bank
       select and swap, valid bits, counters, error status
   * - ``gdp_prog_table``
     - Two banks of 16 programs in one 32-entry array, and the capture register
       that holds a packet's program word while it waits in p1
   * - ``gdp_rf_1r1w``
     - RAM wrapper, with a behavioural model in simulation and 16
       ``fakeregfile_32x46`` tiles in the asap7 build
   * - ``gdp_clock_gate``
     - Clock gate wrapper, with a latch and an AND in simulation and the asap7
       ``ICGx1`` cell in the asap7 build
   * - ``gdp_valid_decoder``
     - Emitted, pushed and popped flags, prefix sums of the slot lengths, header
       length, growth behind each policy slot, the slot map carried to the head
   * - ``gdp_field_updater``
     - New IPv4 and UDP lengths, two IPv4 header checksums, the UDP checksum by
       RFC 1624 from the parser's residual, the UDP zero rules, patch words
   * - ``gdp_hdr_xbar``
     - Header beats from lane-to-slot resolution (X1) and the 224-to-1 byte gather
       (X2), each with its own valid bit
   * - ``gdp_payload_merger``
     - Payload offset queue, removal of leading whole beats at the input, skid
       buffer, rotation with one carry beat, join with the header beats, runt and
       tkeep detection
   * - ``gdp_out_framer``
     - tkeep, tlast and tuser, truncation at MAX_LEN, zero-length drop, the
       two-entry output buffer, counter events

Pipeline
--------

A PHV accepted in cycle t moves through the stages below. The packet pipeline
advances as a whole when the head is empty or is being taken, so its stage
registers need no handshake of their own.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - t
     - PHV and metadata handshake. The program read is issued to
       ``{active bank, program}`` and the valid bit is sampled
   * - t+1
     - Program word from the array (held in the capture register while the
       packet waits). Emitted flags and lengths
   * - t+2 to t+4
     - Prefix sums, header length, growth. Masked ones-complement sums
   * - t+5, t+6
     - New lengths, IPv4 checksums, UDP checksum, zero rules. Patch words are
       written into the PHV as the packet enters the head
   * - t+7
     - Head. Lane-to-slot resolution of header beat 0
   * - t+8
     - Byte gather of header beat 0
   * - t+9
     - Merger joins header beat 0 with the payload into the output buffer
   * - t+10
     - ``o_m_tvalid`` for the first beat

A program word is 700 bits, with slot 0 in the low bits and the policy above
slot 31. Each slot takes 21 bits, from the low end INDEX, PUSH, POP, BASE and
LEN - 1 in six bits. The policy takes 28 bits, its fields in the STAGE_POLICY
order without the unused register bits. The 16 tiles are 736 bits wide, and the
36 bits above the word are written as zero.

Every packet sends at least one header beat through the crossbar, and its
control (H, P and the causes known from the PHV) rides with those beats. A
packet with H = 0 sends one beat with no header bytes. This keeps the latency
independent of H and removes the control queue between head and merger, which
could deadlock a packet whose header needs three beats.

The PHV is needed twice, by the masked sums at the start and by the gather at
the end. It therefore travels through the stage registers p1 to p7 and the
crossbar's own copy, eight 1,792-bit registers with no reset. The stage
registers of ``gdp_pkt_pipe``, the decoder and the updater are clocked through
``gdp_clock_gate`` wrappers enabled by the pipeline advance, in place of a hold
multiplexer on every flop, so the advance net drives three clock gates rather
than about 19,000 multiplexers. The crossbar's X1 and X2 registers have gates of
their own on their load enables. Every clock gate takes ``i_test_enable``, so a
scan shift clocks the gated registers whatever their functional enable.

The payload merger and the output framer clock their wide data registers
through ``gdp_clock_gate`` wrappers too, and each of these gates takes
``i_test_enable``. The merger has one gate for the skid head, one for the second
skid entry and one for the carry beat. The framer has one gate for each of its
two buffer entries, which hold the beat data together with its count, last flag
and error causes. Each of these groups has 522 to 529 flops and no reset. The
skid head is loaded on every pop and on a push into an empty skid, the second
entry on every push, the carry when an output beat takes the head into it, and
a framer entry when a beat is pushed at its write pointer. A skid entry that is
loaded but stays empty is read only in lanes past the end of the packet, which
leave with their tkeep bits low. Loading the skid this way keeps the tail length
arithmetic out of the gate enables, which are the merger's output handshake or
the payload input handshake plus a few gates. The merger has no output beat
register of its own, because its beat is written straight into the framer's
buffer. The merger's packet control register (24 bits) and the 16 two-bit
entries of its offset queue keep their enable multiplexers, because a clock gate
and its own clock branch would save too little on so few flops. The control
state of both units keeps its reset and its ungated clock.

A gate goes only where it saves area on a group of 64 flops or more that share
one load enable. The program capture register, the APB staging buffer and the
register file do not meet that rule and keep their enable multiplexers. The
capture register loads from the multiplexer that already selects ``o_prog``
(the array word in the cycle after a packet read, the held word after it), so
a gate would remove no cell. APB writes the staging buffer one byte lane of one
slot at a time, and READBACK loads it whole. No group of 64 flops shares a
load enable, and a gate over a larger group would still need a hold
multiplexer on every flop that the write leaves alone. In the asap7 build the
register file is 16 ``fakeregfile_32x46`` tiles that hold their own data, and
its behavioural path is not synthesized.

Flow control
------------

``o_phv_ready`` depends only on registers, namely CTRL.ENABLE, the head, the
crossbar stages, the merger's offset queue and the READBACK hold. Through the
crossbar's ready it also sees the merger's state and the fill of the framer's
output buffer, all of them registers. The crossbar's X1 and X2 stages advance
when the next stage is free or being emptied, so the next packet's first
header beat waits, already gathered, while the merger finishes the current
packet. The payload port has a two-entry skid buffer with a
registered ready. The merger advances when the output buffer has room and every
input beat that the next output beat needs is present. The output buffer holds
two beats, ``o_m_tvalid`` comes from a register, and ``i_m_tready`` reaches only
that buffer.

The payload input stage takes P from the offset queue at the start of each
input packet and drops its ``floor(P/64)`` leading beats before the skid, so the
merger always starts a packet at the beat that holds byte P. With H at least P,
output beat k needs input beats up to k only, so the merger consumes at most
one input beat per output beat and the output never idles.

The APB read data, ready and error are registers. They are loaded in the setup
phase of each transfer and at the end of each COMMIT or READBACK wait, so no
APB input reaches an APB output. ``make synth`` fails when any path from an
input port to an output port is found, other than the reset gating of the four
handshakes.

Layout
------

Each unit is laid out on its own (see the README), and its ports carry the
budgets of ``syn/pnr/constraint.sdc``. The clock uncertainty of 80 ps for
setup and 20 ps for hold is charged once per register-to-register path, at the
flop that captures it. The outputs of a unit are therefore timed against the
virtual clock, which carries no uncertainty, and the next unit's inputs are
timed into its flops with it. Charging it at every unit boundary as well would
take 80 ps from each unit along the ready chain (framer, merger, crossbar and
packet pipeline), although the chain is one path of one cycle.

Two units route globally without overflow and then leave thousands of
violations after the first pass of detailed routing. The packet pipeline left
21,776 at 45 % utilization and a placement density of 0.55, and 20,267 at
35 % and 0.45, about 70 % of them on M2 and most of those end-of-line
keep-out. Spreading the cells by a third changed the count by 7 %, so
placement density is not the cause. The crossbar at ``lanes4`` left 54,014 at
25 % utilization.

A run of the packet pipeline at 35 % and 0.45 was left to go on past its
first pass, and it converged: 20,267 violations after the first pass, then
4,193, 3,994, 150, 17, 4, 4, 1, 1 and none after the ninth, in 3.5 hours at up
to 18.7 GB. It passes ``make pnr`` with no change to the unit, so the earlier
runs were only stopped too early. ``make pnr-drc-bins`` binned the violations
of its second pass by the cell master under each one and by its distance from
the die edge and the nearest port:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Cell master under the violation
     - Violations
     - Cells of that master
     - Violations a cell
   * - ``AO221x1``
     - 1,533
     - 1,529
     - 1.00
   * - ``AO32x1``
     - 262
     - 555
     - 0.47
   * - ``OA211x2``
     - 355
     - 1,763
     - 0.20
   * - ``AND3x1``
     - 313
     - 2,896
     - 0.11
   * - ``AO21x1``
     - 341
     - 4,194
     - 0.08
   * - ``DFFHQx4``
     - 184
     - 12,684
     - 0.01
   * - No cell (over a gap or a tap)
     - 467
     -
     -

Of the 4,193, 57 % are end-of-line keep-out and 49 % end-of-line keep-out on
M2. Only 129 lie within 20 um of the die edge and 550 within 5 um of a port,
so the unit's 7,549 ports are not what slows the router. The violations
gather on the ``AO221x1`` cells, whose pins the router reaches only after
several passes in a dense row, and to a lesser degree on ``AO32x1``. Keeping
synthesis off both would likely shorten the routing, but no run has tried it.
The crossbar's gather is mostly ``AO32x1`` (8,515 of about 30,000 cells at
``lanes4``), and its run was stopped after the first pass, so whether it
converges is still open. Its violations have not been binned.

Changes from the original plan
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Change
     - Reason
   * - A slot with push and pop both set is unused, and counts neither as pushed
       nor as popped
     - Unused slots with pop set and a valid index counted as popped headers and
       corrupted both lengths
   * - The control rides with the header beats, and every packet sends at least
       one beat
     - The control queue was written after the last header beat, which
       deadlocked headers of three beats, and an H = 0 packet skipped the
       crossbar and left one cycle early
   * - The covered sum m uses the pseudo-header of the packet's own L4 protocol,
       and a TCP checksum of zero is sent as 0xFFFF
     - An outer UDP checksum over an encapsulated TCP packet was wrong by the
       difference between the protocol values
   * - Commit rule R4 requires an even PH slot base and a length that holds the
       addresses
     - An odd base put each address byte into the wrong half of its word in the
       aligned masked sum
   * - Commit rule R5 requires the named slots to be distinct
     - Two updates on one slot would write the same words

Design review
=============

The plan was reviewed before any design work, and the review had only the
requirements and the plan. Each finding below comes with the case that broke
the plan, the fix that the design carries, and the test or run that covers it.
Findings DR-1 to DR-11 come from the first review. SR-1 to SR-4 come from a
second reading of the plan, and each of them held for the plan as written.
LR-1 to LR-3 come from a review of the layout constraints and the sign-off
checks.
Test names are runs of ``make test`` (``top/<test>`` from ``dv/top/tests.txt``,
``unit/<unit>`` from ``dv/unit``). Proofs are tasks of ``make formal`` and
cover points are bins that ``make coverage`` requires, both listed in the test
plan.

.. list-table::
   :header-rows: 1
   :widths: 7 26 8 29 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One enable for the whole beat pipeline. A 1,514-byte packet with
       H = P = 54 still owes 23 payload beats when the next header beat is
       gathered, and nothing can hold it
     - high
     - The crossbar stages have their own valid bits and the merger pulls
       header beats. The merger advances only with output room and the input
       beats it needs
     - ``top/random`` (stalls and backpressure), ``top/zero_idle``
       (back-to-back 64- and 65-byte frames), the throughput phases of
       ``unit/merger``, proofs ``merger_progress`` and ``xbar_beats``, cover
       point ``cg_port.cp_tlast_held``
   * - DR-2
     - Reset of the block alone in mid-traffic leaves the packet buffer
       offering a stale tail, and every later PHV pairs with the wrong payload
     - high
     - ``i_rst_n`` is the reset shared with the neighbours, as ARESETn is for
       both ends of a stream
     - ``top/reset_mid`` (neighbour models reset too, APB access and PHV in the
       first cycle after reset)
   * - DR-3
     - IPv6/UDP with a received zero checksum and the tunnel bit clear leaves
       the field at 0x0000
     - medium
     - Sent as 0xFFFF and the packet is marked in error (UDP_ZERO)
     - ``top/pcap`` directed cases ``ipv6_zero_tunnel`` and the tunnel-clear
       zero case, ``top/kat`` zero rules, ``unit/updater``, cover point
       ``cg_ipv6_zero.cp_tunnel``
   * - DR-4
     - With H = 0 and P = 255 the merger drops three beats before output
       beat 0, so the latency depends on P
     - medium
     - P enters an offset queue at the handshake and the input stage drops
       leading beats ahead of the merger
     - ``top/latency``: 10 cycles for every P in 0, 63, 64, 132, 255 and H in
       0, 42, 64, 192, cover point ``cg_packet.x_lane_beats``
   * - DR-5
     - A shim after UDP, or VXLAN encapsulation with the outer UDP slot named,
       leaves the shim bytes out of the checksum
     - high
     - The covered sum runs from the UDP slot to the end of the header and is
       corrected for every word the block rewrites inside it
     - ``top/pcap`` directed ``shim_push``, ``vxlan_encap*``, checked by scapy
       and tshark, ``unit/updater``
   * - DR-6
     - A VLAN push before IPv4 with a shim after UDP writes total length 62
       and UDP length 42 instead of 58 and 38
     - medium
     - Growth behind a slot counts only bytes pushed or popped after it
     - ``top/pcap`` directed ``vlan_push_shim``, ``unit/decoder``, cover point
       ``cg_packet.cp_growth``
   * - DR-7
     - Routed VXLAN encapsulation with an inner TTL decrement leaves the inner
       IPv4 header summing to 0xFEFF
     - medium
     - Two IPv4 policy slots, each with its own checksum and length bits
     - ``top/pcap`` directed ``vxlan_encap_routed*``, both headers checked by
       tshark, cover point ``cg_checksum.x_field_crossing`` (IPv4 header
       checksum rewrites)
   * - DR-8
     - A packet waits during a long sink stall while a READBACK uses the read
       port, and the packet is decoded with the shadow entry
     - high
     - The packet's program word is held in a capture register that a
       readback never loads
     - ``top/readback_stall``, the capture test in ``unit/framer``, and the
       array model that drives X after a cycle with no read, proof
       ``table_bank``, cover points ``cg_port.cp_readback_phv`` and
       ``cg_port.cp_readback_out``
   * - DR-9
     - A 9,216-byte input with a push passes a MAX_LEN of 9,216, and a 64-byte
       input with 128 bytes pushed needs three beats
     - medium
     - The idle-cycle target is over input lengths, MAX_LEN resets to 9,344,
       and line rate is judged at the output length
     - ``top/zero_idle``, which includes 9,216-byte inputs with 128 bytes
       pushed and checks that none is cut, cover points ``cg_packet.cp_growth``
       (128 pushed) and ``cg_packet.cp_max_len_cut``
   * - DR-10
     - The stall enables drive about 19,000 flops through hold multiplexers
     - medium
     - The first synthesis showed the area was needed, so the stage registers
       of ``gdp_pkt_pipe``, the decoder and the updater are clocked through
       clock gates behind ``gdp_clock_gate``, and the advance drives three
       gates. The crossbar's X1 and X2 registers, the merger's skid head,
       second skid entry and carry beat, and the framer's two buffer entries
       are gated on their load enables
     - ``make synth`` area by unit (37,454 um2 in all, against 41,252 um2
       before the gates), and every top-level test in ``make test`` runs
       through the gates. ``make pnr`` times the gate enables on their own
       after clock tree synthesis, at both corners. After routing their worst
       setup slack is 1,759.8, 1,128.7, 868.7 and 818.6 ps in the framer,
       merger, decoder and updater (``make pnr UNIT=<unit>
       UNIT_SIZE=<size>``). The packet pipeline and the crossbar have no
       routed layout against the current constraints. Results under Layout
       in Gerlach-DPRS design gives every run
   * - DR-11
     - Area rows left out the slot state carried to the head and the program
       capture register
     - low
     - Rows updated from the margin
     - ``make synth BLOCK=deparser`` area by unit: decoder 2,674 um2 with
       its slot state, against its row of 2,800 um2, and tables and APB
       3,022 um2 with the capture register, against 2,800 um2. The margin
       row absorbs the 222 um2 by which the tables exceed their row (Area by
       unit under Layout in Gerlach-DPRS design)
   * - SR-1
     - Unused slots have pop set and a valid index, so they count as popped
       headers and a total length of 100 becomes 52
     - high
     - A slot with push and pop both set is unused and counts neither as
       pushed nor as popped. Unused slots are exempt from the commit rules
     - ``top/pcap`` directed ``shim_push`` (the failing case itself: unused
       slots point at the valid Ethernet instance), ``unit/decoder`` (unused
       slots pointing at valid headers), ``top/kat`` (push, pop and unused
       slots), ``top/regs`` (unused slots exempt)
   * - SR-2
     - A 192-byte header deadlocks: its control reaches the merger only after
       the last header beat, which cannot enter the full crossbar
     - high
     - The control rides with the header beats, and every packet, H = 0
       included, sends at least one beat
     - ``top/kat`` and ``top/latency`` with H = 192, ``unit/xbar`` with hdr_len
       192, proof ``xbar_beats``, cover points ``cg_packet.cp_beats`` and
       ``cg_packet.cp_hdr_len``
   * - SR-3
     - A TCP packet encapsulated in VXLAN gets a wrong outer UDP checksum,
       because the covered sum was defined with protocol 17 only
     - medium
     - The covered sum uses the pseudo-header of the packet's own L4 protocol,
       and a TCP checksum of 0x0000 is sent as 0xFFFF
     - ``top/pcap`` directed ``vxlan_encap_tcp``, ``vxlan_encap_tcp_zero``,
       checked by scapy and tshark
   * - SR-4
     - Commit accepts an odd-aligned IPv6 pseudo-header slot, and the aligned
       masked sum adds each address byte in the wrong half of its word
     - medium
     - Commit rule R4: the PH slot is used, starts on an even byte and holds
       the addresses (40 bytes for IPv6, 20 for IPv4)
     - ``unit/apb`` (R4 boundary cases), ``top/regs`` (R4 breaks), proof
       ``apb_commit`` (a table word is written only by a COMMIT whose rules
       passed)
   * - LR-1
     - Hold at a unit boundary is checked only against a launch from the
       capturing unit's own tree. The unit SDC launched every input from that
       unit's latest tree, also for hold, and gave outputs a hold requirement
       that cannot fail. The decoder's header length leaves a 300 ps tree,
       passes the packet pipeline as a wire and is captured in the crossbar's
       X1 control behind a 450 ps tree, about 100 ps short of hold by the
       SDC's tree figures. The block constraints let the PHV inputs change 20 ps after the
       edge, while the unit layout timed them at 500 ps
     - high
     - Minimum delays count from the ideal edge. An input takes the earliest
       BC tree of the units that can launch it, and each output must hold
       until the same time, so both ends of a boundary are checked. Every
       block port holds for 130 ps, as the interface specification states
     - ``make pnr UNIT=<unit>`` of each unit laid out, with setup and hold
       judged at both corners (results under Layout in the design document)
   * - LR-2
     - ``make synth`` passes whatever the setup slack, because it only checks
       that a timing summary was printed
     - medium
     - ``syn/sta.tcl`` prints the worst and total setup slack at the slow
       corner and fails when either is negative or no path is constrained
     - ``make synth``
   * - LR-3
     - ``make pnr`` fails a run only on WC setup and BC hold, so a negative
       hold slack at WC is printed and passes
     - medium
     - The report judges setup and hold at WC and BC, for the whole unit, the
       clock gate enables and the named paths
     - ``make pnr``, ``make pnr-sta``

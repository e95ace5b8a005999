Known issues
============

Every deparser test in ``make test`` and every deparser proof in ``make
formal`` passes, and none is listed here as a known failure. The one expected
failure of the joined tests is listed in the parser's known issues. The items below are targets
not yet met or measured, checks that are not complete, and weaknesses found by
reading or by the gate-level checks. The first three are release checks.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Item
     - Figure
     - Reason
   * - No routed layout of the crossbar
     - Global routing without overflow at ``lanes4``, 42.6 ps of setup slack
       at WC and 10.9 ps of hold slack at WC after it (``make pnr-sta
       UNIT=gdp_hdr_xbar PNR_STAGE=grt``); detailed routing not run
     - A detailed routing of the crossbar takes about 15 GB, and the
       machine's memory went to the packet pipeline and the smaller units.
       ``make pnr`` runs it, and its result is not known
   * - No routed layout of the packet pipeline
     - Global routing without overflow, 19.2 ps of setup slack at WC and no
       negative hold after it (``make pnr-sta UNIT=gdp_pkt_pipe
       PNR_STAGE=grt``); 22,253 violations after the first detailed routing
       pass, and the second pass ended at 17,463 when the run ran out of
       memory beside another layout (``make pnr UNIT=gdp_pkt_pipe``)
     - The run needs about 20 GB alone for detailed routing, over two hours
       on six threads, and was not run again. Detailed routing under Layout
       in the design gives the run
   * - Five deparser units not laid out again
     - Framer, merger, decoder, tables and updater met under the earlier
       configuration (``make pnr UNIT=<unit>``)
     - The layout configuration now allows the platform's hold buffers, and
       these units have not run under it
   * - Hold buffers from the WC hold check
     - 6,726 hold buffers in the packet pipeline, most on its PHV input
       (``make pnr UNIT=gdp_pkt_pipe``)
     - One SDC serves both corners, and the block's ports may change 130 ps
       after the edge at either corner, while the unit's gated tree reaches
       its flops at up to 471 ps at WC. Each PHV input bit therefore needs
       over 300 ps of hold delay at WC. The block's area figure comes from
       ``make synth`` and has none of these buffers
   * - CI over its 30-minute aim on some runs
     - 1,911 s on 8 cores with no other job, and 4,241 s on 2 cores pinned
       with ``taskset`` beside a layout (``.ci/run``)
     - The same machine ran the tree before the extended tests in 1,632 s on
       the same day, against 784 s on an earlier day, so about 280 s come
       from the extended tests (their test phase went from 766 s to
       1,016 s) and the rest from the machine. The latest run, with the
       extended tests and one more test and planted fault, took 677 s on 8
       cores with no other job. The planted faults and the testbench builds
       take most of the time and scale with the cores. Every run stayed
       inside CI's limit of 120 minutes
   * - ``merger_data`` is bounded
     - Depth 7 (``make formal``)
     - A k-induction at depth 2 with the ``merger_count`` lemmas did not
       finish in 400 s with bitwuzla or 300 s with boolector, and abc pdr was
       at frame 5 after 6 minutes. Byte placement over longer orderings of
       packets is checked in simulation only
   * - Units over their plan rows
     - Crossbar 15,304 um2 (row 11,500), updater 6,875 (4,500),
       ``gdp_pkt_pipe`` 7,236 (6,000), tables and APB 3,022 (2,800)
       (``make synth``)
     - The block meets its target at 37,454 um2, because the margin row and
       the smaller units absorb the difference
   * - Short gate-level top-level run
     - Smoke and known-answer tests, seed 1 only (``make gls``)
     - The build takes over an hour. The 10 ps clock-to-Q delay of the
       Verilator flop models means the run checks function, not timing
   * - Data outputs unknown between beats in a 4-state simulation
     - ``o_m_tdata`` and ``o_m_tkeep`` X in 29 of 29 cycles before the first
       beat and 170 of 199 cycles without a beat (``make gls``)
     - They come from framer entries without reset. ``o_m_tvalid`` is low
       then and the specification sets no value, so silicon is not affected
   * - The RTL does not compile in Icarus
     - Errors in Icarus 13 (``iverilog -g2012 -DSYNTHESIS -f rtl/gdp.f``)
     - Icarus stops at the packed struct constant of ``gdp_out_framer``,
       given as a named assignment pattern, and at variable selects of packed
       struct arrays in constant contexts in ``gdp_apb_regs`` and
       ``gdp_pkt_pipe``, so the 4-state checks run on the netlist only
   * - Timing before placement on data pins only
     - The path from ``i_rst_n`` is falsed (``make synth``)
     - The reset net is unbuffered before placement
   * - Coverage builds draw other random values
     - none
     - The binaries of ``make coverage`` can draw other values from the same
       seed than those of ``make test``, so their random traffic differs
   * - Counters never reach their upper bits
     - About 10,000 events at most in one test (``make test``)
     - PKT_IN, PKT_OUT, ERRORS, TRUNCS and DROPS can only be cleared, never
       preset, so bit 31 and the 32-bit wrap need more than 2^31 events. A
       counter built narrower than 32 bits would pass every test
   * - STATUS.IDLE is not checked low for every kind of packet
     - Checked on reads while a taken packet's last output beat is still
       ahead (``top/readback_stall`` and every STATUS read in ``make test``)
     - A packet with no output bytes and the input tail read after a MAX_LEN
       cut leave no mark at the output port by which the testbench can tell
       that they are still inside, so reads in those cycles are not compared
   * - Reset gating of the handshakes not checked on the netlist
     - ``dv/gls/tb_gls_reset.sv`` samples no output while reset is held
       (``make gls``)
     - ``o_phv_ready``, ``o_s_tready``, ``o_pready`` and ``o_m_tvalid`` must
       be low in every cycle of reset, and the RTL tests check it, but a
       netlist whose reset gate on one of them was lost would pass the
       deparser's gate-level checks. The parser's and the stage's reset
       benches do check it
   * - No reset in joined traffic
     - Reset comes once, before traffic, in every joined run
       (``make test BLOCK=joined``)
     - The joined testbench does not flush its queues of packets in flight
       on a reset, so it cannot run one mid-traffic. Each block's own tests
       reset it in traffic, but a parser that offers a leftover beat in the
       first cycle after a shared reset is never run against the deparser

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
   * - ``multibeat``
     - Output lengths 1 to 640, so 1 to 10 beats with every last-beat byte
       count, under gaps, stalls and backpressure
     - Passes
   * - ``random``
     - 1,500 packets per seed over 15 random programs that obey the commit
       rules and one uncommitted program, random bitmaps, offsets, payloads up
       to 9,300 bytes, random MAX_LEN, malformed tkeep and tuser, with random
       gaps, stalls and backpressure (seeds 1 to 6)
     - Passes
   * - ``latency``
     - Cycles from the PHV handshake to the first ``o_m_tvalid`` for P of 0,
       63, 64, 132 and 255 and H of 0, 42, 64 and 192, with the block idle, the
       payload offered and the sink ready. All 20 figures must be equal, at
       most 12 and equal to the specified 10
     - Passes, 10 cycles every time
   * - ``zero_idle``
     - Back-to-back packets with H at least P, every input length from 64 to
       9,216 with the growth cycling over 0 to 128, then every growth from 0
       to 128 at 64, 65, 127, 128, 1,514 and 9,216 bytes. Any idle output
       cycle between the first and the last beat fails, and so does a packet cut
       at the reset MAX_LEN
     - Passes, 0 idle cycles in 700,801 beats, about 110 s
   * - ``reset_mid``
     - Reset in mid-traffic three times, with the neighbour models reset too.
       A PHV and an APB access start in the first cycle after reset, the PHV
       waits for CTRL.ENABLE, the programs are reloaded and every later packet
       matches (seeds 1 and 2)
     - Passes
   * - ``bank_swap``
     - Two different program sets, 24 SWAPs during full-rate traffic with and
       without backpressure, and a COMMIT, READBACK and staging readout after
       each. At least one PHV handshake must meet a SWAP access cycle (seeds 1
       and 2)
     - Passes
   * - ``readback_stall``
     - READBACK and staging reads while the sink holds ``i_m_tready`` low for
       60 to 100 cycles with packets in the pipeline, then every packet checked
     - Passes
   * - ``enable_toggle``
     - CTRL.ENABLE cleared and set four times in mid-traffic. No PHV is taken
       while it is clear and every accepted packet finishes
     - Passes
   * - ``regs``
     - Reset values, access types, unmapped and read-only accesses, write-only
       reads, PSTRB on every writable register and command, the MAX_LEN floor,
       two breaks of each commit rule R1 to R5, unused slots exempt from the
       rules, READBACK of a valid and an invalid entry, SWAP, and each error
       cause once with its sticky bit, its counters, W1C and CNT_CLEAR. A PHV
       handshake and an output tlast are also timed to meet CNT_CLEAR and W1C
       in the same cycle, and the counter must end at 1 and the bit set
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
match the model, COMMIT must take two access cycles, READBACK three and every
other access one, ``o_phv_ready`` must be low in the second READBACK cycle, and
a read of a register whose value the model knows must return it.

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
* STATUS.IDLE is checked only once both sources are empty.
* In ``monte_carlo`` an output of zero bytes ends the chain with a failure,
  because there is no packet to feed back.

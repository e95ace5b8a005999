Parser design review
====================

The parser plan was reviewed before any design work, and the review had the
requirements, the deparser's architecture and specification, and the plan.
Each finding below comes with the case that broke the plan, the fix that the
design carries, and the test or run that covers it. Test names are runs of
``make test``: ``parser/top/<test>`` from ``dv/parser/top/tests.txt``,
``parser/unit/<unit>`` from ``dv/parser/unit``, and ``joined/top/<test>`` from
``dv/joined/top/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 7 28 8 27 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - One lookup per cycle in a loop (position add, 256-to-1 key byte
       select, compare of 64 entries, lowest-index pick, action select,
       length, new position) comes to about 4 ns at the slow corner against
       3.125 ns
     - high
     - A lookup takes a compare cycle and a resolve cycle with the match
       vector registered between them. Each stage holds two packets that take
       turns, so every TCAM port and key selector works in every cycle
     - ``make synth BLOCK=parser`` (the lookup paths in its timing report),
       ``parser/top/latency``, ``parser/unit/stage``
   * - PR-2
     - Ethernet, IPv4 and TCP with 12 option bytes: a 32-byte TCP extraction
       does not fit a 20-byte TCP slot of the deparser
     - high
     - The graph and the programs must agree. The standard graph ends after
       TCP's fixed 20 bytes, sends each IPv4 IHL to its own program, and takes
       IPv6 extension headers of 8 to 64 bytes
     - ``joined/top/identity`` (byte for byte with TCP options, IPv4 options
       of every IHL and IPv6 extension headers), ``parser/top/kat``
   * - PR-3
     - A START change under traffic with a packet of the old graph held in
       stage 1 by a stalled PHV port, and the old entries removed after a
       fixed wait: the packet ends in NO_MATCH
     - high
     - A generation bit in the key, sampled with START, and STATUS.DRAIN,
       which stays set while a packet of the old generation can still look
       up an entry
     - ``parser/top/gen_change``, ``parser/top/commit_live``, the commit
       cases of ``parser/unit/stage``
   * - PR-4
     - A 1,518-byte frame with tuser on beat 24: the PHV is due before tlast,
       so it either leaves without UPSTREAM or waits and loses its fixed
       latency
     - medium
     - UPSTREAM and the length look at the window only (length up to 256
       with a longer flag)
     - ``parser/top/upstream``, ``parser/top/kat``, ``parser/unit/ingress``
   * - PR-5
     - Alternating 1-beat and 2-beat packets at one beat per cycle offer two
       packets every three cycles against one every two
     - medium
     - Throughput is one packet every two cycles, enough for 100GbE at every
       frame length. Faster bursts are held off by tready
     - ``parser/top/wire_pace``, ``parser/top/burst``, the wire sweep of
       ``parser/unit/ingress``
   * - PR-6
     - Lane i taking stage i's two headers writes header 2 over header 3
       where they overlap, against "later wins"
     - medium
     - Lane i takes header i in the first step and header i + 5 in the
       second, and higher lanes win within a step
     - ``parser/top/overlap``, ``parser/unit/extract``
   * - PR-7
     - ODD has no input on the deparser, so a program that updates the UDP
       checksum sends a wrong one silently
     - medium
     - A packet with any error cause takes the error program
     - ``joined/top/errors``, ``parser/top/errors``
   * - PR-8
     - Parser and deparser joined through a buffer of fewer than four beats
       deadlock on any packet of four or more beats
     - medium
     - The specification requires a packet output that takes beats without
       waiting for PHVs, and the joined testbench uses a 32-beat buffer
     - ``joined/top/deadlock``
   * - PR-9
     - A header that is not taken could still apply its program or DONE.
       With a fixed two-cycle turn, an idle packet sees one of two latencies
     - low
     - A header not taken applies nothing. The turns stop when the pipeline
       is empty, so an idle packet always takes an X turn, and both turns
       have the same latency
     - ``parser/top/errors``, ``parser/top/latency`` (both turns),
       ``parser/unit/stage``

Found during design
-------------------

Three faults of the plan were found while the units were designed, and a
fourth, in the fix of PD-2, by reading the RTL. Each comes with a failing
case. They change the architecture, and they have not had a review of their
own.

.. list-table::
   :header-rows: 1
   :widths: 7 28 8 27 30

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PD-1
     - One window capture that holds a complete window until its turn: a
       3-beat packet holds it four cycles, against 3.81 cycles of wire time
       for a 129-byte frame, and 2-beat frames of 65 to 77 bytes fill the
       skid. The input stalls at wire pacing
     - high
     - Two window buffers, so the next window fills while one waits. The
       block holds 13 window copies instead of 12
     - The wire sweep of ``parser/unit/ingress`` (every length from 64 to
       300 bytes and 9,216 bytes), ``parser/top/wire_pace``
   * - PD-2
     - A lookup compares against an entry, the PHV port stalls the pipeline,
       and a COMMIT to that entry lands before the resolve: the lookup would
       read the new action with the old match
     - high
     - The TCAM writes a committed action one cycle after its value. When
       that write falls in a stall, the TCAM holds its resolved actions until
       the pipeline advances and the match registers load the new compare
     - The commit and stall commit cases of ``parser/unit/stage``, and
       ``a_resolve_held_in_stall`` in every test. No top-level test makes a
       held packet resolve on the entry being changed, as Known issues lists
   * - PD-3
     - Turns every two cycles take packets in pairs one cycle apart in each
       stage, so extraction would see an X and a Y packet in adjacent cycles
     - medium
     - The X window moves one cycle ahead of its state, and the X packet's
       first extraction step runs beside its last resolve, so windows move
       every two cycles and both turns have the same latency
     - ``parser/unit/stage``, ``parser/unit/extract``,
       ``parser/top/latency``
   * - PD-4
     - With the action of PD-2 written only when the pipeline advances, a
       COMMIT followed by a COMMIT or READBACK while the PHV port stalls a
       full pipeline holds ``o_pready`` low for as long as the port stalls.
       Software stalls the port whenever it clears a downstream block's
       ENABLE, and the three blocks share one APB master, so the register
       bus hangs
     - high
     - The action write of PD-2 lands in the COMMIT's second access cycle,
       so no access waits. COMMIT takes two access cycles and READBACK one
     - ``parser/top/cmd_stall``, ``parser/top/readback_wait``,
       ``parser/top/gen_change``, the stall commit cases of
       ``parser/unit/stage``, the commands right after a COMMIT in
       ``parser/unit/apb``

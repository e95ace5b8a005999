Parser known issues
===================

The items below are parser targets that are not yet met or not yet measured,
checks that are not complete, and weaknesses found by reading or by a test.
Each has its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cell area misses its target
     - ``make synth BLOCK=parser`` gives 66,125 um2 against the target of
       45,000 um2, and the target stays. The first synthesis gave 71,166 um2.
       Three changes since then cut the stages from 20,752 to 16,172 um2, the
       TCAM from 14,417 to 13,422 um2 and the area of every flop by a fifth.
       Extraction grew from 27,543 to 28,626 um2 against its row of 10,500 um2,
       because its rotator, rewritten in one-hot four-way levels after a trial
       at one bit a byte showed 8 % less area, came out larger at full size.
       The two-input levels have not been put back and measured again. A
       second attempt built each lane as a 64-byte funnel out of the window
       and a placement at EXT_BASE, copying at most 64 bytes of a header. It
       passed the parser's 49 test runs and, synthesized alone with the
       parser's settings (the stock flow on ``gdp_prs_extract``, which has no
       make target), measured 20,786 um2 against 27,242 um2 for the rotators
       alone, which would put the parser near 59,300 um2. It did not land,
       because it carried an unused alignment option and its coverage
       exclusions were not redone. The flow
       maps a two-input mux to about two cells (0.24 um2 of logic in a rotator
       with registered selects, against 0.131 um2 for one AO22), and the five
       lanes hold about 76,000 such muxes, so at that mapping the rotators
       alone need about 18,000 um2. Options not yet tried: fewer extraction
       lanes over more cycles (the plan's fallback, which costs latency that
       the 28-cycle target leaves only one cycle of), selects registered a
       cycle early for the two steps whose headers are known a cycle ahead, and
       the TCAM storing its two care bits in place of value and mask (which
       changes what READBACK returns for value bits outside the mask)
   * - No layout of the parser
     - ``make pnr`` has no configuration for the parser's units yet, so no
       routed timing, hold or DRC figure exists for it
   * - The top-level tests have not run on the netlist
     - ``make gls BLOCK=parser GLS_CHECKS=top`` builds ``tb_parser`` on the
       netlist in Verilator and runs the smoke and known-answer tests. It needs
       about 7 GB and an hour, and it has not been run. The Icarus reset and
       traffic checks run on the netlist (see the README)
   * - A 32-beat packet buffer stalls the parser's input at wire pacing
     - Joined to the deparser through a 32-beat buffer, 9,216-byte frames at
       100GbE wire pacing stall the parser's input for 6 cycles each, 24 in
       the identity cases (``joined/top/full_rate`` with
       ``+CASES=@identity``, listed as an expected failure). The deparser
       takes a packet's payload only after its PHV, which leaves the parser
       27 cycles after the window and reaches the deparser one cycle later
       through the match-action model, so up to 37 beats wait in the buffer.
       With a 40-beat buffer the same run has no stall. The specification
       gives both figures. No deadlock was seen with 32 beats
   * - Graph and program space of the standard graph
     - The deparser emits each header through a fixed-length slot, so the
       standard graph gives each IPv4 IHL its own program (1 to 11) and each
       IPv6 extension length its own bitmap bit (8 to 64 bytes in bits 9 to
       15 and 22). The graph uses 62 of the 64 entries, and an IPv6
       extension header costs one more lookup. Packets whose parsed header
       is longer than the deparser's 192 emitted bytes cannot pass byte for
       byte

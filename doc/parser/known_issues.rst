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
     - ``make synth BLOCK=parser`` gives 71,166 um2 against the target of
       45,000 um2, and the target stays. Every unit but the register file is
       over its plan row: extraction 27,543 against 10,500, the stages 20,752
       against 14,500, the TCAM 14,417 against 10,500, checksum 3,258 against
       2,000, ingress 3,098 against 2,000 (its second window buffer is not in
       the plan) and the output buffer 1,778 against 1,200. This was the first
       synthesis of the parser, and no area change has been tried. Options
       not yet tried are fewer extraction lanes over more cycles (the plan's
       fallback, which costs latency that the 28-cycle target leaves only one
       cycle of), rotators that shift by the header start only once per
       packet, a TCAM that stores the masked value so that its compare needs
       one gate less per bit, and a key select that shares its first levels
       between the two turns of a stage
   * - No layout of the parser
     - ``make pnr`` has no configuration for the parser's units yet, so no
       routed timing, hold or DRC figure exists for it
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

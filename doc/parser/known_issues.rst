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

Parser known issues
===================

The items below are parser targets not yet met or measured, checks that are
not complete, and weaknesses found by reading or by a test.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Item
     - Figure
     - Reason
   * - Cell area misses its target
     - 66,125 um2 against 45,000 um2, with extraction at 28,626 um2 against
       its row of 10,500 um2 (``make synth BLOCK=parser``)
     - The five extraction lanes hold about 76,000 two-input muxes, which the
       flow maps to about two cells each (0.24 um2 against 0.131 um2 for one
       AO22), so the rotators alone need about 18,000 um2
   * - No layout
     - No routed timing, hold or DRC figure (``make pnr``)
     - ``make pnr`` has no configuration for the parser's units yet
   * - Top-level tests not run on the netlist
     - Not run (``make gls BLOCK=parser GLS_CHECKS=top``)
     - The run needs about 7 GB and an hour. The reset and traffic parts run
       on the netlist
   * - A 32-beat packet buffer stalls the parser's input at wire pacing
     - 6 cycles for each 9,216-byte frame, 24 in the identity cases
       (``joined/top/full_rate`` with ``+CASES=@identity``, an expected
       failure of ``make test``)
     - The deparser takes a packet's payload only after its PHV, which leaves
       the parser 27 cycles after the window and reaches the deparser a cycle
       later, so up to 37 beats wait. With 40 beats there is no stall, and no
       deadlock was seen with 32. The specification gives both sizes
   * - Graph and program space of the standard graph
     - 62 of the 64 entries
     - Each header is emitted through a fixed-length slot, so each IPv4 IHL
       takes its own program (1 to 11) and each IPv6 extension length its own
       bitmap bit (8 to 64 bytes in bits 9 to 15 and 22), at one more lookup.
       A parsed header longer than the deparser's 192 emitted bytes cannot
       pass byte for byte

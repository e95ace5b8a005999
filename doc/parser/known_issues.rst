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
     - 46,478 um2 against 45,000 um2, with extraction at 14,418 um2 against
       its row of 10,500 um2 and the TCAM at 11,118 um2 against 10,500 um2
       (``make synth BLOCK=parser``)
     - Synthesis in the parser design notes gives every unit against its
       row in the plan
   * - TCAM and extraction not laid out
     - 113,846 and 189,476 cells after synthesis, no reduced size
       (``make pnr UNIT=gdp_prs_tcam``, ``make pnr UNIT=gdp_prs_extract``)
     - Both are over the 40,000 cells that one layout takes here, and neither
       has a size parameter yet. ``make pnr`` runs them at full size. The
       extraction's floorplan misses setup at WC by 269.8 ps (``make pnr-sta
       UNIT=gdp_prs_extract PNR_STAGE=floorplan``, before the xp cells), so
       its lanes need a second look before any layout
   * - Three units without a routed result
     - Ingress, stages and checksum have no routed result (``make pnr
       BLOCK=parser``)
     - Their runs started late and had not finished when the last figures
       were taken. Their floorplans time with 173.4,
       180.2 and 122.5 ps of setup slack at WC
   * - Top-level tests not run on the netlist
     - Not run (``make gls BLOCK=parser GLS_CHECKS=top``)
     - Not yet tried on the parser's netlist of 460,041 cells, so its build
       time and memory in Verilator are not known. The reset and traffic
       parts pass on the netlist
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
       pass byte for byte, and an IPv6 extension header over 64 bytes sets
       its instance bit with no length bit, so no program emits it whole
   * - No planted fault on the funnel and placement lines
     - 0 of 30 rows (``make mutants BLOCK=parser``)
     - No extraction row lost its line when the lanes changed, so no row was
       drawn again, and the table's extraction rows sit on the mask and
       state logic
   * - No cover point for a header over 64 bytes
     - none in ``prs_coverage.sv`` (``make coverage BLOCK=parser``)
     - ``ext_bound``, ``kat`` with ``@ext_bound`` and the extraction
       testbench's ``longer_than_64`` corner run such headers, but the
       top-level cover points do not count them
   * - Two planted faults on one stage line
     - 29 different faults in 30 rows (``make mutants BLOCK=parser``)
     - M07 and M33 plant the same change on the same line of
       ``gdp_prs_stage.sv``, so their planted copies are identical. Both rows
       build and their line is still there, so both stay in the table
   * - No top-level test depends on the TCAM's held actions
     - ``cmd_stall`` still passed with the TCAM's hold select removed, in a
       copy of the tree run outside ``make test``
     - ``cmd_stall``, ``readback_wait``, ``gen_change``, ``commit_live`` and
       ``stalls`` freeze the TCAM, but no held packet resolves on the entry
       being changed in that stall. The stage testbench checks that case
       against its model, and ``a_resolve_held_in_stall`` runs in every test
   * - The model's random graphs are checked against the same interpreter
     - The random graphs of the model testbench, 40 graphs of 100 packets
       (``parser/unit/model`` in ``make test BLOCK=parser``)
     - The graph generator's prediction and the model's both run
       ``prs_core``, so the test checks only the register path into the
       model. The interpreter is checked on its own by the hand values of
       the model testbench and ``ext_bound``, the causes and P that
       ``errors`` and ``lookahead`` state, and the scapy comparison of
       ``kat``, which runs the standard graph only

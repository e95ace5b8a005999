# Gerlach-DPRS

Gerlach-DPRS is a 100 Gb/s deparser and packet modifier for the last stage of a
programmable match-action pipeline. It turns a 1,792-bit packet header vector
(PHV) and a 32-bit validity bitmap into a 512-bit AXI4-Stream at one packet per
cycle, rewrites IPv4 and UDP lengths and checksums incrementally, and is loaded
with 16 emit programs over APB. It runs on one clock of 320 MHz in ASAP7.

```
  APB4 ----------> gdp_apb_regs ----> gdp_prog_table (2 banks x 16 programs)
                                             |
  PHV + metadata -> p1 .. p7 packet pipeline (gdp_pkt_pipe)
                      |   gdp_valid_decoder: emitted slots, offsets, H, growth
                      |   gdp_field_updater: lengths, checksums, patch words
                      v
                    head (p7)
                      |
                      v
                    gdp_hdr_xbar: X1 lane resolution, X2 byte gather
                      |   header beats
                      v
  payload in ----> gdp_payload_merger: offset queue, beat drop, skid, rotate, join
                      |
                      v
                    gdp_out_framer: tkeep, tlast, tuser, MAX_LEN, 2-beat buffer --> packet out
```

## Features

- PHV of 32 8-bit, 32 16-bit and 32 32-bit containers with a 32-bit validity
  bitmap, one PHV accepted per cycle.
- 16 emit programs in two banks, with 32 slots each (validity index, push,
  pop, PHV base, length) and a checksum policy. Up to 32 header instances and
  192 emitted header bytes.
- IPv4 total length and header checksum for two IPv4 headers, UDP length, and
  the UDP checksum by RFC 1624 from the parser's residual, with the UDP zero
  rules. The payload is never read.
- Payload joined at any byte offset, leading whole beats dropped at the input,
  so the latency is fixed at 10 cycles whatever the offset, header or program.
- Truncation at MAX_LEN, zero-length drop, error marking in `tuser`, sticky
  error causes and counters.
- APB4 register file with a staging buffer, commit rule checks, readback and
  a bank swap between packets. The C header is `sw/include/gdp_regs.h`.

The specification is `doc/interface.rst`. The design is described in
`doc/design.rst`, the tests in `doc/testplan.rst` and `doc/testbench.rst`, the
plan review in `doc/design_review.rst` and the open items in
`doc/known_issues.rst`.

## Release 1.0

This is release 1.0 of the deparser. Its ID register reads 0x4744_0100, block
code 0x4744 with major version 1 and minor version 0, as `doc/interface.rst`
describes. The release contains the six units of the diagram, the register
header, the specification and design documents, the testbenches with their
reference model, scapy and tshark checks, the proofs, the planted faults, and
the synthesis and layout configuration. The parser below is a separate block
in the same repository and is not part of this release.

Every figure in this README stands beside its target and the make target that
measured it. Two release checks are not met, and `doc/known_issues.rst` gives
each with its reason:

- `make pnr` has no routed result for the crossbar.
- The merger, decoder, tables and updater were laid out before the clock
  uncertainty was added, and they have not been laid out again against it.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, PHV handshake to first output beat | fixed, at most 12 cycles | 10 cycles for P of 0, 63, 64, 132, 255 and H of 0, 42, 64, 192 | `make test` (`top/latency`) |
| Idle output cycles, back-to-back packets, 64 to 9,216 bytes, 0 to 128 pushed | 0 | 0 in 700,801 beats | `make test` (`top/zero_idle`) |
| Cell area, the 16 program table tiles included | under 40,000 um2 | 37,454 um2 | `make synth BLOCK=deparser` |
| Setup slack at 3.125 ns, slow corner, 80 ps uncertainty, before placement | no negative slack | worst 649 ps (`o_phv_ready` against its 40 % output budget), 1,155 ps register to register | `make synth BLOCK=deparser` |
| Paths from an input port to an output port | only the reset gating of the four handshakes | none other | `make synth BLOCK=deparser` |
| RTL lines and branches hit | 90 % each | 860 of 860 lines, 250 of 250 branches, 3 constant functions and 1 layout-only branch excluded | `make coverage` |
| Cover points of the test plan | every bin hit | 19 of 19 points, every bin | `make coverage` |
| Proofs and covers | pass, each with its depth | 15 of 15 (see below) | `make formal` |
| Planted faults | 30, at most 2 waived | 30 of 30 killed, none waived | `make mutants BLOCK=deparser` |

The proofs, with what was reduced, are listed in `doc/testplan.rst`:

| Proof | Unit | Kind |
|---|---|---|
| `fifo_full`, `fifo_odd` | `gdp_fifo`: order, nothing lost or duplicated, level and flags | unbounded (k-induction depth 3, and pdr) |
| `xbar_beats` | `gdp_hdr_xbar`: beats per head, first and last flags, control, head taken with the last beat | unbounded (pdr) |
| `apb_commit` | `gdp_apb_regs`: PREADY bound, table written only by a passed COMMIT into the shadow bank | unbounded (k-induction depth 8) |
| `table_bank` | `gdp_apb_regs` with `gdp_prog_table`: a packet's word comes from the bank active at its handshake | unbounded (k-induction depth 5) |
| `apb_write` | `gdp_apb_regs`: a COMMIT that passes every rule and writes the table is reachable | cover, step 69 |
| `merger_count` | `gdp_payload_merger` with `gdp_out_framer`: lengths and order of the packets | unbounded (k-induction depth 3) |
| `merger_prog_lemmas`, `merger_progress` | the same pair at a queue of 4 and 8 beats a packet: the lemmas, then a beat leaves within 8 cycles with the lemmas assumed | unbounded (k-induction depths 3 and 10) |
| `merger_data` | the same pair: every byte in its place | bounded, depth 7 |

Area by unit from `make synth`, against the plan's budget rows. Before is the
design with the stage-register gates only, after adds the gates of the merger
skid, carry and framer buffer, the updater's stage structs, the registered APB
response and the packet pipeline as a unit of its own:

| Unit | Before (um2) | After (um2) | Budget (um2) |
|---|---|---|---|
| `gdp_hdr_xbar` | 15,296 | 15,304 | 11,500 |
| `gdp_pkt_pipe` (before: the top's own logic) | 6,794 | 7,236 | 6,000 |
| `gdp_field_updater` with its three masked sums | 6,924 | 6,875 | 4,500 |
| Tables and APB (`gdp_rf_1r1w` tiles, `gdp_apb_regs`, `gdp_prog_table`) | 2,986 | 3,022 | 2,800 |
| `gdp_valid_decoder` | 2,633 | 2,674 | 2,800 |
| `gdp_payload_merger` | 1,941 | 1,812 | 2,500 |
| `gdp_out_framer` | 735 | 532 | 1,500 |
| Block | 37,309 | 37,454 | 40,000 |

Timing before placement uses ideal clocks, no wire load and no reset paths, so
it is only a first check. The layout results are in the section below.

## Layout

`make pnr UNIT=<unit> UNIT_SIZE=<size>` takes one unit through the stock
OpenROAD flow on asap7, from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`,
at 3.125 ns with both corners (WC for setup, BC for hold). The SDC gives every
port of a unit its own minimum and maximum delay from what drives or loads it
in the block. `syn/pnr_report.py` then fails on a missing report or section,
an unrouted net, a router DRC violation or negative slack, and it reports the
enables of the clock gates on their own. The whole block (285,201 cells
after synthesis) is too large to lay out at once, so each unit runs alone. A
unit under 40,000 cells runs at full size, and the register file runs with the
program table and its 16 `fakeregfile_32x46` tiles as macros
(`syn/pnr/gdp_pnr_tables.sv`).

Two units are over 40,000 cells and run at a reduced size through their own
parameters, chosen so that each pipeline stage keeps the longest path it has
at full size:

- The crossbar runs with `GATHER_LANES` of 4 (`UNIT_SIZE=lanes4`). Each of its
  64 lanes is the same 224-to-1 byte select behind the same X1 lane map, and
  lane resolution in X1 stays whole, so the base of lane 63 and the carry into
  the next beat still pass every slot compare, all six scan levels and the
  carry add. What the reduced run leaves out is load: each byte of the X1 PHV
  register drives 4 gather lanes instead of 64.
- The field updater runs with `IP4_SUMS` of 0 (`UNIT_SIZE=ip4sums0`). The two
  IPv4 header sums and old-length reads run in parallel with the UDP ones, and
  the UDP sum is the deepest of the three because of the pseudo-header
  weighting in front of its tree. At the reduced size both IPv4 slots take the
  UDP sum and length word, so the checksum sums, length adders and wrap flag
  of the last two stages keep every input they have at full size. Before
  technology mapping, the longest path of each stage has the same number of
  gate levels at both sizes (83, 30, 20, 28 and 27).

The SDC charges the clock uncertainty (80 ps setup, 20 ps hold) once per
path, at the flop that captures it, so a unit's outputs are timed without it
and the next unit's inputs into their flops with it (see Layout in
`doc/design.rst`). Cells are counted after layout without fill and tap cells,
and the area is the placed design area. Each row is one run of the `make pnr`
command in its first column, and the target of every column is the release
check above: no negative setup slack at WC, no negative hold slack at BC and
no DRC violation. The framer's row is from a run on the current RTL and SDC.
The other four rows come from runs before the clock uncertainty (the updater
on the current RTL, the others on the RTL before the width names and
concurrent invariant checks, which Yosys proved equivalent to it), and they
are not yet repeated, as `doc/known_issues.rst` lists:

| Unit, size | Cells | Area (um2) | Setup slack WC (ps) | Hold slack BC (ps) | Clock gate enables, setup WC / hold BC (ps) | DRC |
|---|---|---|---|---|---|---|
| `make pnr UNIT=gdp_out_framer`, current SDC | 3,803 | 648 | 65.2 | 34.1 | 461.1 / 127.5 | 0 |
| `make pnr UNIT=gdp_pkt_pipe`, current SDC, 35 % utilization | 43,825 | 7,854 | 50.0 | 2.4 | 848.3 / 319.1 | 0 |
| `make pnr UNIT=gdp_payload_merger`, SDC without the uncertainty | 14,153 | 1,850 | 89.7 | 22.2 | 1,256.7 / 201.2 | 0 |
| `make pnr UNIT=gdp_valid_decoder`, SDC without the uncertainty | 16,686 | 2,797 | 97.7 | 21.7 | 948.6 / 361.6 | 0 |
| `make pnr UNIT=gdp_pnr_tables` (16 tiles as macros), SDC without the uncertainty | 13,796 | 3,482 | 38.1 | 3.5 | no clock gate | 0 |
| `make pnr UNIT=gdp_field_updater UNIT_SIZE=ip4sums0`, SDC without the uncertainty | 39,012 | 4,287 | 214.1 | 25.3 | 902.0 / 408.6 | 0 |

The worst setup path of each unit ends at a port, against the budget that the
SDC gives it (the framer's `o_beat_ready`, the merger's
`o_hdr_ready`, the decoder's `o_emitted_p2`, the program word `o_prog` of the
tables). The block's area figure stays the one from `make synth`.

The packet pipeline's detailed routing took nine passes and 3.5 hours at up
to 18.7 GB (20,267 violations after the first pass, then 4,193, 3,994, 150,
17, 4, 4, 1, 1 and none). Earlier runs had been stopped in the second pass.

The crossbar has no routed result, and the release check of `make pnr` is not
met for it. It ran through global routing, and the table gives its timing
there, with wires estimated from the global routes, as
`make pnr-sta PNR_STAGE=grt` reports it:

| Unit, size | Cells after synthesis | Setup slack WC (ps) | Hold slack BC (ps) | Clock gate enables, setup WC / hold BC (ps) | Detailed routing |
|---|---|---|---|---|---|
| `gdp_hdr_xbar`, `lanes4`, SDC without the uncertainty | 29,930 | 121.0 | 37.3 | 1,351.7 / 247.3 | stopped with 54,014 violations after the first pass |

The crossbar ran on the RTL before the width names, which Yosys proved
equivalent. The reasons, the earlier runs and what is known of the cause are
in `doc/known_issues.rst` and in Layout in `doc/design.rst`.

`make pnr-sta UNIT=<unit> UNIT_SIZE=<size>` times a unit that is already laid
out against the current `syn/pnr/constraint.sdc`, at both corners, without
running the flow again. It reads the final database, or the database after
global routing with `PNR_STAGE=grt`, writes `sta_<stage>.rpt` and
`sta_<stage>_paths.rpt` next to the flow's own reports and judges them with
`syn/pnr_report.py`, so it fails on the same timing faults as `make pnr`. Set
`PNR_BUILD` to time a copy of the layout folder. After the idle budgets were
split again, `make pnr-sta` gave the four routed units the same worst slacks as
`make pnr`, because no idle path is the worst path of a unit.

## Gate-level checks

`make gls GLS_NETLIST=<netlist>` simulates the netlist of `make synth` with the
platform's cell models and the project's own models of `fakeregfile_32x46` and
the clock gate cell. It first checks in Icarus that every control output is
known in every cycle after a reset started from X. The second Icarus check,
also from X, reads the registers after reset, sends a packet whose program was
never written and a packet through a committed 14-byte program, and checks
each packet, the counters and ERR_STATUS, with every control output known in
every cycle and the data outputs known on every beat. It then builds the
top-level testbench on the netlist in Verilator and runs the smoke and
known-answer tests. `GLS_CHECKS` picks the parts (`reset`, `traffic`, `top`).
The two Icarus parts take about 3 minutes and 3 GB.

For the Verilator build, the sequential cell models are copied with their
timing-check notifier tied to 0 and a 10 ps clock-to-Q delay on each flop
output. Verilator updates the cells' flop tables like blocking assignments, so
flops on gated and ungated clocks would otherwise race. The netlist's C++ is
compiled with clang at `-O0` (`GLS_CXX` picks another compiler), because gcc
12 needs over 10 GB for some of its files. The top-level part needs about
7 GB of free memory and took 68 and 73 minutes in its two runs on the
8-core development machine.

| Gate-level check | Netlist | Result | Make target |
|---|---|---|---|
| Control outputs known after a reset from X, data inputs at zero | current | 448 of 448 checks over 64 cycles | `make gls GLS_CHECKS=reset` |
| Traffic from X, three cases | current | 19 of 19 checks, no unknown output in 231 checked cycles | `make gls GLS_CHECKS=traffic` |
| Traffic from X, three cases | earlier | 17 of 19, ERR_STATUS bits 2 and 3 unknown after the packet without a program | `make gls GLS_CHECKS=traffic` |
| Control outputs known after a reset from X, data inputs unknown (`+DATA_X`) | earlier | 448 of 448 | the reset check's binary from `make gls` run with `+DATA_X` |
| Smoke test, seed 1 | current | 16 of 16 checks | `make gls GLS_CHECKS=top` |
| Known-answer test, seed 1 | current | 196 of 196 checks | `make gls GLS_CHECKS=top` |

The current netlist is the one of `make synth` on the current RTL, whose
figures are given above. The earlier netlist came from the RTL before the
layout parameters `GATHER_LANES` and `IP4_SUMS` (whose defaults keep the full
logic), the width names, the concurrent invariant checks and the packet
pipeline's masking of the updater's causes. Yosys equivalence checks
(`equiv_make`, `equiv_simple`, `equiv_induct`, run by hand and not part of a
make target) proved the first two of those changes equal to the RTL before
them, with 27,390 of 27,390 and 115,151 of 115,151 cells proven. The masking
clears UDP_ZERO and LEN_WRAP for a packet without a valid program, whose
updater results come from a table entry that may never have been written. The
traffic check failed on the earlier netlist for that reason and passes on the
current one. The smoke and known-answer tests passed on both netlists, and the
`+DATA_X` reset run was made on the earlier one only. An earlier netlist still,
before the framer held
`o_m_tlast` and `o_m_tuser` low without a beat, failed the reset check with
those two outputs unknown in every cycle (320 of 448).

## Parser

The parser is the deparser's companion block, usable alone. It takes packets
from the MAC on a 512-bit AXI4-Stream, walks a parse graph of 64 TCAM entries
over the first 256 bytes of each packet, and produces one PHV per packet with
the deparser's metadata (bitmap, program index, P, C and m), an error flag and
its causes. Every packet is forwarded unchanged to the packet buffer. Its top
is `gdp_parser_top`, its file list `rtl/gdp_parser.f`, its specification
`doc/parser/interface.rst`, and its C header `sw/include/gdp_prs_regs.h`.

```
  packet in --> gdp_prs_ingress: skid, packet output register ----------------> packet out
                  |  two 256-byte window buffers, length, UPSTREAM, turns
                  v
                gdp_prs_stage x5: two packets each, two lookups per packet  <--> gdp_prs_tcam
                  |  key bytes, length, position, bitmap, marks, headers        (64 entries,
                  v                                                             5 lookup ports)
                gdp_prs_extract: 5 rotate-and-mask lanes, PHV register
                  |                        gdp_prs_csum: C, m, ODD
                  v                          |
                gdp_prs_out: 2-entry PHV and metadata buffer <-------+--------> PHV out
  APB4 -------> gdp_prs_apb_regs: START, programs, staging, COMMIT, READBACK, counters
```

Features:

- A 41-bit key per lookup (generation bit, 8-bit state, four key bytes at
  offsets of 0 to 63 from the header start), lowest-numbered valid match.
- Actions with a header length that is a constant or a constant plus a nibble
  times 4 or a byte times 8 (IPv4 IHL, TCP data offset, IPv6 extension
  length), lookahead steps, DONE, a bitmap bit, extraction to any PHV byte,
  the program index and the IP and L4 marks.
- Up to 10 lookups a packet in five stages, one packet every two cycles, and
  a fixed latency of 27 cycles from the window's last beat for a packet that
  finds the block idle.
- C and m for the deparser's UDP update, with IPv4 and IPv6 pseudo-headers,
  UDP-style and IP-derived L4 lengths and the zero rule.
- Errors NO_MATCH, DEPTH, WINDOW, SHORT, ODD and UPSTREAM, each sending the
  packet to the error program.
- Graph changes under traffic through the generation bit and the drain bit
  STATUS.DRAIN, and entry commits that every lookup sees whole.

The design notes are `doc/parser/design.rst`, the tests and cover points are
in `doc/parser/testplan.rst`, the plan review is
`doc/parser/design_review.rst`, and the open items are in
`doc/parser/known_issues.rst`.

### Parser results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last window beat to PHV valid, idle block | fixed, at most 28 cycles | 27 cycles for both turns | `make test` (`parser/top/latency`) |
| Input stalls at 100GbE wire pacing, 64 to 9,216 bytes | none | none in 238 frames at the top, and none for every length from 64 to 300 bytes and 9,216 bytes at the ingress | `make test` (`parser/top/wire_pace`, `parser/unit/ingress`) |
| Single-beat burst | one every two cycles | six in consecutive cycles while the buffers fill, then one every two cycles | `make test` (`parser/top/burst`) |
| Parser tests | pass | 49 runs (40 top-level, 9 unit) | `make test BLOCK=parser` |
| Joined parser and deparser tests | pass | 11 runs, and the 32-beat full-rate run fails as listed | `make test BLOCK=joined` |
| Cell area | under 45,000 um2 | 66,125 um2, misses (see below) | `make synth BLOCK=parser` |
| Setup slack at 3.125 ns, slow corner, 80 ps uncertainty, before placement | no negative slack | worst 1,000 ps (a counter of the register file, from `i_phv_ready` against its 40 % input budget), 1,423 ps register to register | `make synth BLOCK=parser` |
| Lookup compare cycle, key select to the TCAM port register | within the cycle | 1,594 ps arrival, 1,423 ps slack | `make synth BLOCK=parser` |
| Lookup resolve cycle, TCAM port register to the stage state | within the cycle | 1,540 ps arrival, 1,475 ps slack | `make synth BLOCK=parser` |
| Paths from an input port to an output port | only the reset gating of the four handshakes | none other | `make synth BLOCK=parser` |
| RTL lines and branches hit | 90 % each | 731 of 731 lines, 247 of 247 branches, 3 constant functions and 1 constant branch excluded | `make coverage BLOCK=parser` |
| Cover points of the test plan (`doc/parser/testplan.rst`) | every bin hit | 24 of 24 points, every bin | `make coverage BLOCK=parser` |
| Proofs and covers | pass, each with its depth | 11 of 11: the output buffer and the ingress packet path in order, unchanged and unduplicated (k-induction depth 3), a beat leaving within 5 ready cycles (pdr), the COMMIT and READBACK waits (pdr), STATUS.DRAIN set exactly while a packet of the old generation is in the capture or the stages (pdr, with the window data and the TCAM results left free), no input-to-output path but the reset (structural), and four covers | `make formal BLOCK=parser` |
| Planted faults | 30, at most 2 waived | 29 killed, 1 waived as equivalent (`dv/mutants/parser_mutants.tsv`, six rows drawn again after the area changes removed their lines) | `make mutants BLOCK=parser` |

Area by unit from `make synth BLOCK=parser`, against the plan's budget rows,
now and in the first synthesis. The parser misses its area target by
21,125 um2. Since the first synthesis, the flops map to `DFFHQNx1` instead of
`DFFHQx4` (a fifth less area per flop), the stage picks its key bytes from one
128-byte region in one-hot four-way levels, and the TCAM compares against
split care bits. Extraction grew, because its rotator, rewritten in four-way
levels after a trial at one bit a byte showed 8 % less area, measured 4 %
larger at full size. Extraction alone is 18,126 um2 over its row. The
known-issues list gives the options that were not tried.

| Unit | Now (um2) | First synthesis (um2) | Budget (um2) |
|---|---|---|---|
| `gdp_prs_stage`, five, with two window copies each | 16,172 | 20,752 | 14,500 |
| `gdp_prs_tcam`, 64 entries and five lookup ports | 13,422 | 14,417 | 10,500 |
| `gdp_prs_extract`, five lanes, its window and the PHV register | 28,626 | 27,543 | 10,500 |
| `gdp_prs_csum` | 3,249 | 3,258 | 2,000 |
| `gdp_prs_ingress`, two window buffers | 2,781 | 3,098 | 2,000 |
| `gdp_prs_out` | 1,560 | 1,778 | 1,200 |
| `gdp_prs_apb_regs` | 316 | 321 | 1,200 |
| Margin | | | 3,100 |
| Block | 66,125 | 71,166 | 45,000 |

Timing before placement uses ideal clocks and no wire load, and every unit
has over 0.9 ns of slack there. The parser has not been laid out.

`make gls BLOCK=parser` runs the same kind of checks on the parser's netlist
from `make synth BLOCK=parser`, with `dv/gls/prs_gls_reset.sv` and
`dv/gls/prs_gls_traffic.sv`. The reset check holds reset for 4 cycles from X
with the data inputs at zero, starts an APB read of ID in the first cycle after
reset, and checks that `o_s_tready`, `o_m_tvalid`, `o_m_tlast`, `o_m_tuser`,
`o_phv_valid`, `o_phv_error`, `o_phv_cause`, `o_pready` and `o_pslverr` are
known in each of the 64 cycles after it. The traffic check loads a graph of
four entries (Ethernet, IPv4 with IHL 5 and protocol 17, UDP, and an 0x88B5
frame) and sends four packets back to back while the PHV port is stalled for
60 cycles. It compares each PHV and its metadata, the packet output, the
counters and ERR_STATUS with values worked out from the specification, and
requires every control output known in every cycle. Icarus 13 cannot compile
the reference model, so the expected values are written into the testbench,
and the model gives the same values under Verilator. The two Icarus parts take
about 10 minutes and up to 6 GB.

| Parser gate-level check | Netlist | Result | Make target |
|---|---|---|---|
| Control outputs known after a reset from X, data inputs at zero, and the ID read | current | 595 of 595 checks | `make gls BLOCK=parser GLS_CHECKS=reset` |
| Traffic from X, four packets | current | 52 of 52 checks, no unknown output in 282 checked cycles | `make gls BLOCK=parser GLS_CHECKS=traffic` |
| Control outputs known after a reset from X | earlier | 339 of 595, `o_m_tlast`, `o_m_tuser`, `o_phv_error` and `o_phv_cause` unknown in all 64 cycles | `make gls BLOCK=parser GLS_CHECKS=reset` |
| Smoke and known-answer tests on the netlist | | not run | `make gls BLOCK=parser GLS_CHECKS=top` |

The earlier netlist is the parser's first synthesis, before the packet output
held `o_m_tlast` and `o_m_tuser` low without a beat and the PHV port held the
error flag and causes low without a PHV. Its traffic check compared every
value correctly but found the same four outputs unknown until the first beat
and the first PHV.
## Match-action stage

The match-action stage is the third block, usable alone and placed between the
parser's PHV port and the deparser's. It builds a 128-bit key from four PHV
containers, looks it up in an exact-match table of two ways of 256 rows, runs
the action that the lookup selects, and passes the PHV on. An action rewrites
up to four containers, sets and clears bitmap bits, can replace the emit
program index, and drives two stateful ALUs, each on its own array of 512
64-bit words. Its top is `gdp_ma_top`, its file list `rtl/gdp_ma.f`, its
specification `doc/ma/interface.rst`, and its C header
`sw/include/gdp_ma_regs.h`.

```
  PHV in --> gdp_ma_ingress: 2-entry skid, bank at the handshake, slots, gateway, PHV copies
               | c1 PHV                                  | c6, c8 PHV
               v                                         |
             gdp_ma_key: 4 container selects,            |
               masks, CRC-8 x2, CRC-9 x2                 |
               | c3 rows, match key       | c3 hashes    |
               v                          |              |
             gdp_ma_match: 2 ways x 256   |              |
               rows, valid bit per bank   |              |
               | c5 action, data          v              v
               +-----------------> gdp_ma_salu <---- gdp_ma_action: 2 banks x 16 words,
                                   2 ALUs, 2 x 512     | 4 ALU operations, bitmap, program
                                   x 64-bit arrays --->+ c8
                                                       v
                                                     gdp_ma_out: 2-entry buffer --> PHV out
  APB4 -----> gdp_ma_apb_regs: 2 configuration banks, SWAP, DRAIN, staging, COMMIT,
              READBACK, register access, CLEAR, counters, ERR_STATUS
```

Features:

- A gateway on the bitmap and the error flag, a key of four containers with a
  match mask and a register mask, and row indices from two CRC-8s that are one
  to one on every key byte.
- Two ways of 256 rows with a valid bit per bank, way A first on a double hit,
  and a default action per bank on a miss.
- Actions of four byte-enabled ALU operations (set, add, subtract, AND, OR,
  XOR) on the PHV as it entered, the higher operation winning per byte, with
  bitmap set and clear masks and a program index.
- Two stateful ALUs with five conditions, ten update kinds for lo and hi with
  the carry of lo into hi, and five output selects, for counters, count-min
  sketches, Bloom filters and trackers. Consecutive slots on one word see each
  other's update under any stall.
- Two configuration banks swapped between PHVs, with STATUS.DRAIN, row and
  action COMMIT and READBACK, register reads and writes ordered with the PHVs,
  and a clear sweep after reset and on CLEAR.
- One PHV every two cycles and a fixed latency of 10 cycles from the handshake
  for a PHV that finds the stage idle.

The cycle schedule is in `doc/ma/design.rst`, the plan review in
`doc/ma/design_review.rst`, and the open items in `doc/ma/known_issues.rst`.

### Match-action results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, PHV handshake to `o_phv_valid`, idle stage | fixed, at most 12 cycles | 10 cycles over 30 PHVs; 11 and 10 for a PHV one and two cycles behind another | `make test` (`ma/top/latency`) |
| Throughput, output always ready | one PHV every two cycles | 400 PHVs at 1.997 cycles each in, 2.000 out | `make test` (`ma/top/throughput`) |
| Input stalls at 100GbE wire pacing with register accesses running | none | none in 600 frames of 64 bytes (34 accesses), 600 frames of 64 to 9,216 bytes (1,271 accesses) and 60 frames of 9,216 bytes (481 accesses) | `make test` (`ma/top/wire_pace`) |
| Stage tests | pass | 58 runs (45 top-level, 13 unit) | `make test BLOCK=ma` |
| RTL lines and branches hit | 90 % each | 693 of 693 lines, 325 of 325 branches, 5 constant functions and 1 unreachable default arm excluded | `make coverage BLOCK=ma` |
| Cover points of the test plan | every bin hit | 35 of 35 points, every bin | `make coverage BLOCK=ma` |
| Proofs and covers | pass, each with its depth | 7 of 7 (see below) | `make formal BLOCK=ma` |
| Planted faults | 30, at most 2 waived | 28 killed, 2 waived (M18, M19) | `make mutants BLOCK=ma` |
| Cell area, the RAM tiles included | under 24,000 um2 | 22,614 um2 | `make synth BLOCK=ma` |
| Setup slack at 3.125 ns, slow corner, 80 ps uncertainty, before placement | no negative slack | worst 1,076 ps (an APB input into the action staging registers against its 40 % input budget), 1,513 ps register to register | `make synth BLOCK=ma` |
| Paths from an input port to an output port | only the reset gating of the three handshakes | none other | `make synth BLOCK=ma` |

The proofs, with what was cut, are in `formal/ma`:

| Proof | Unit | Kind |
|---|---|---|
| `salu_slots` | `gdp_ma_salu` against a sequential model of the slots: every update applied once in slot order, register reads and writes, stalls, the outputs and the sweep, on one tracked word of each array | unbounded (k-induction depth 4) |
| `salu_idle` | the same after a sweep, with the array contents free, to give traces | bounded, depth 14 |
| `out_buffer` | `gdp_ma_out`: order, nothing lost or duplicated, valid held, data stable, advance low exactly when full | unbounded (k-induction depth 3) |
| `ingress` | `gdp_ma_ingress`: every accepted PHV admitted once and in order with its bank, gateway and metadata, slots never adjacent, a waiting register access taken within its bound and once | unbounded (pdr), PHV data cut to a one-bit tag |
| `salu_cover`, `out_cover`, `ingress_cover` | two slots on one word with a stall between them, a full buffer, a register access taken after 32 PHVs | covers, depths 14, 10 and 72 |

Area by unit from `make synth BLOCK=ma`, against the plan's rows:

| Unit | Area (um2) | Budget (um2) |
|---|---|---|
| Ingress, with the input skid and the PHV copies (`gdp_ma_ingress`) | 4,535 | 4,300 |
| Key and hashes (`gdp_ma_key`) | 1,849 | 1,300 |
| Match, with its 12 tiles (`gdp_ma_match`, 1,170 of logic and the valid bits) | 4,540 | 4,000 |
| Action, with its 10 tiles (`gdp_ma_action`, 4,230 of logic) | 5,055 | 3,800 |
| Stateful ALUs, with their 8 tiles (`gdp_ma_salu`, 1,392 of logic) | 3,691 | 4,500 |
| Output buffer (`gdp_ma_out`) | 1,555 | 1,200 |
| APB registers and configuration banks (`gdp_ma_apb_regs`) | 1,390 | 1,000 |
| Block | 22,614 | 24,000 (rows 20,100 and a margin of 3,900) |

A `fakeregfile_128x64` tile is 275 um2 in its Liberty file, so the 20 tiles
of the ways and arrays take 5,504 um2 of the block.

The timing report of `make synth BLOCK=ma` names the paths below, each with
its worst slack before placement:

| Path | Start | Slack (ps) |
|---|---|---|
| Forwarded update loop, result register to result register | `u_salu` result register | 2,025 |
| Array read into the update | register array tile | 1,818 |
| Key container selects | `u_ingress` skid read pointer | 2,343 |
| Action source A selects | `u_action` action RAM read flag | 2,228 |
| Stateful operand selects | `u_action` action RAM read flag | 1,616 |
| Match way read address | `u_regs` row index | 1,868 |
| Register array read address | `u_action` action RAM read flag | 2,309 |
| Action table read address | `u_regs` action address | 1,980 |

These figures use ideal clocks and no wires, so they are only a first check.
The stage has no layout yet.

## Building and testing

The test command is:

```
make test
```

It builds the unit and top-level testbenches of the three blocks with
Verilator and runs every test in `dv/unit` and `dv/top/tests.txt` (deparser),
`dv/parser/unit` and `dv/parser/top/tests.txt` (parser), `dv/ma/unit` and
`dv/ma/top/tests.txt` (match-action stage) and `dv/joined/top/tests.txt` (the
three blocks joined), including the scapy and tshark checks. `BLOCK=deparser`,
`BLOCK=parser`, `BLOCK=ma` or `BLOCK=joined` runs one set, and `BLOCK` also picks the block of `make lint`, `make elab`, `make
coverage`, `make formal`, `make gls`, `make synth` and `make mutants`. The
other targets are `make lint` (Verilator `-Wall` and slang on the simulation
and asap7 builds), `make elab` (Yosys elaboration with latch, loop and driver
checks), `make coverage` (the same tests on coverage builds, with the 90 %
limits and the cover points), `make formal` (the SymbiYosys proofs), `make
mutants` (the planted faults) and `make synth` (the OpenROAD flow's synthesis
on asap7). `make coverage-report` only merges and checks the data that the
last coverage run left.

`make test COVERAGE=1` runs every test once, as `make test` does, but builds
the testbenches of the deparser, the parser and the stage with coverage and
keeps the data in `build/cov`. `.ci/run` installs tshark and scapy, runs `make lint` and `make
elab`, starts `make formal` in the background and then runs `make test
COVERAGE=1`, `make coverage-report` and `make mutants`. Each test therefore
runs once in CI, and a test that fails fails the run before the coverage
figures are read. `make pnr` and `make gls` stay outside CI.

The last run of `.ci/run` here, on a fresh clone with an empty HOME, ran with a
detailed routing of 17 GB on four threads beside it, so it was started with
`BIN_JOBS=2 JOBS=3`. It passed lint, elab, every test (29 deparser, 49 parser,
58 stage and 16 joined runs, with the one listed expected failure), the
coverage figures of the three blocks and the 33 proofs in 42 minutes, and its
planted faults were still running when these notes were written. The time on
an idle 8-core machine has not been measured, so the 30-minute aim is not yet
shown.

`make mutants` plants each fault in its own copy of the tree and builds only
the testbench that its row names, for the deparser and the stage with
`QUICK=1` (no C++ optimization, with assertions). The parser's rows keep the
optimized build, because its unit tests run for minutes and pass the time
limit unoptimized. The run passes `+STOP_AT_FAIL`, so the deparser's and parser's top-level
testbenches and the crossbar and merger unit testbenches end at their first
failing check. A
row counts as killed only when its test reports a failure or its assertion or
cycle watchdog fires. A build error, a crash or a wall-clock time-out leaves
the row not run, which fails the target. To run single rows, call
`python3 dv/mutants/mutants.py run --block deparser --only M02 M29`.

You need Verilator 5.052 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys with bitwuzla and yosys-abc, Python 3 with scapy
2.8.0, tshark and, for `make synth` and `make pnr`, OpenROAD-flow-scripts in
`FLOW_HOME`. `make gls` needs Icarus Verilog 13 for the reset and traffic
checks and clang++ for the top-level build.

# Gerlach-DPRS

Gerlach-DPRS is a 100 Gb/s deparser for a programmable match-action pipeline,
with a TCAM-driven parser and a match-action stage that share its packet
header vector (PHV). Each block is usable alone and runs on one 320 MHz clock
in ASAP7.

| Block | Top | File list | Register header | Release |
|---|---|---|---|---|
| Deparser | `gdp_top` | `rtl/gdp.f` | `sw/include/gdp_regs.h` | 1.0 |
| Parser | `gdp_parser_top` | `rtl/gdp_parser.f` | `sw/include/gdp_prs_regs.h` | not released |
| Match-action stage | `gdp_ma_top` | `rtl/gdp_ma.f` | `sw/include/gdp_ma_regs.h` | not released |

The documents are in `doc/`, `doc/parser/` and `doc/ma/`. Each block's
interface specification says what you see at its ports and registers, and
its known-issues list gives every target not met and check not complete.

## Deparser

The deparser turns a 1,792-bit PHV and a 32-bit validity bitmap into a 512-bit
AXI4-Stream, rewriting IPv4 and UDP lengths and checksums on the way.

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

Features:

- PHV of 32 8-bit, 32 16-bit and 32 32-bit containers, one accepted per cycle.
- 16 emit programs in two banks, each of 32 slots (validity index, push, pop,
  PHV base, length) and a checksum policy, for up to 32 header instances and
  192 emitted header bytes.
- IPv4 total length and header checksum for two IPv4 headers, UDP length, and
  the UDP checksum by RFC 1624 from the parser's residual with the UDP zero
  rules. The payload is never read.
- Payload joined at any byte offset with a fixed latency.
- Truncation at MAX_LEN, zero-length drop, error marking in `tuser`, error
  causes and counters.
- Programs loaded through a staging buffer with commit rule checks, readback
  and a bank swap between packets.

Release 1.0 of the deparser reads 0x4744_0100 in its ID register (block code
0x4744, version 1.0). One release check of `make pnr` is not met for it: the
packet pipeline and the crossbar route globally without overflow but have no
detailed routing to its end.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, PHV handshake to first output beat | fixed, at most 12 cycles | 10 cycles for P of 0, 63, 64, 132, 255 and H of 0, 42, 64, 192, and on three programs with checksum updates and push or pop | `make test` (`top/latency`) |
| Idle output cycles, back-to-back packets, 64 to 9,216 bytes, 0 to 128 pushed | 0 | 0 in 704,796 beats, on program 0 and on three programs with checksum updates and push or pop | `make test` (`top/zero_idle`) |
| Deparser tests | pass | 29 runs | `make test BLOCK=deparser` |
| Cell area, the 16 program table tiles included | under 40,000 um2 | 37,454 um2 | `make synth BLOCK=deparser` |
| Setup slack at 3.125 ns, slow corner, 80 ps uncertainty, before placement | no negative slack | worst 649 ps (`o_phv_ready` against its 40 % output budget), 1,155 ps register to register | `make synth BLOCK=deparser` |
| Paths from an input port to an output port | only the reset gating of the four handshakes | none other | `make synth BLOCK=deparser` |
| RTL lines and branches hit | 90 % each | 860 of 860 lines, 250 of 250 branches, 3 constant functions and 1 layout-only branch excluded | `make coverage BLOCK=deparser` |
| Cover points of the test plan | every bin hit | 19 of 19 points, every bin | `make coverage BLOCK=deparser` |
| Proofs and covers | pass, each with its depth | 15 of 15: 8 proofs unbounded, `merger_data` bounded at depth 7, and 6 covers (depths 8 to 14, and 69 for `apb_write`) | `make formal BLOCK=deparser` |
| Planted faults | 30, at most 2 waived | 30 of 30 killed, none waived | `make mutants BLOCK=deparser` |
| Layout, unit by unit | every net routed, no DRC violation, no negative slack at WC and BC | framer, merger, decoder, tables and updater (`ip4sums0`) met at both corners under the configuration before the hold buffers (worst 16.9 ps setup at WC, 7.5 ps hold at BC); packet pipeline and crossbar (`lanes4`) met after global routing only (19.2 and 42.6 ps setup at WC), no detailed routing to its end | `make pnr BLOCK=deparser`, `make pnr-sta UNIT=<unit> PNR_STAGE=grt` |
| Gate-level checks | pass | reset and traffic parts, and the top-level part (smoke and known-answer tests, seed 1), pass on the current netlist | `make gls` |

Timing before placement uses ideal clocks, no wires and no reset paths. Area
by unit, layouts and gate-level checks are under Layout and Gate-level checks
in Gerlach-DPRS design, and the proofs under Formal proofs in its test plan.

## Parser

The parser takes packets from the MAC on a 512-bit AXI4-Stream and produces
one PHV per packet with the deparser's metadata, an error flag and its causes.
Every packet is forwarded unchanged to the packet buffer.

```
  packet in --> gdp_prs_ingress: skid, packet output register ----------------> packet out
                  |  two 256-byte window buffers, length, UPSTREAM, turns
                  v
                gdp_prs_stage x5: two packets each, two lookups per packet  <--> gdp_prs_tcam
                  |  key bytes, length, position, bitmap, marks, headers        (64 entries,
                  v                                                             5 lookup ports)
                gdp_prs_extract: 5 funnel-and-place lanes, PHV register
                  |                        gdp_prs_csum: C, m, ODD
                  v                          |
                gdp_prs_out: 2-entry PHV and metadata buffer <-------+--------> PHV out
  APB4 -------> gdp_prs_apb_regs: START, programs, staging, COMMIT, READBACK, counters
```

Features:

- A parse graph of 64 TCAM entries over the first 256 bytes of each packet,
  with a 41-bit key per lookup (generation bit, 8-bit state, four key bytes at
  offsets of 0 to 63 from the header start) and the lowest valid match.
- Header lengths that are a constant, or a constant plus a nibble times 4 or a
  byte times 8 (IPv4 IHL, TCP data offset, IPv6 extension length).
- Up to 10 lookups a packet in five stages, one packet every two cycles.
- C and m for the deparser's UDP update, with IPv4 and IPv6 pseudo-headers.
- Errors NO_MATCH, DEPTH, WINDOW, SHORT, ODD and UPSTREAM, sent to the error
  program, and graph changes under traffic through STATUS.DRAIN.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last window beat to PHV valid, idle block | fixed, at most 28 cycles | 27 cycles for both turns | `make test` (`parser/top/latency`) |
| Input stalls at 100GbE wire pacing, 64 to 9,216 bytes | none | none in 238 frames at the top, and none for every length from 64 to 300 bytes and 9,216 bytes at the ingress | `make test` (`parser/top/wire_pace`, `parser/unit/ingress`) |
| Single-beat burst | one every two cycles | six in consecutive cycles while the buffers fill, then one every two cycles | `make test` (`parser/top/burst`) |
| Parser tests | pass | 54 runs (45 top-level, 9 unit) | `make test BLOCK=parser` |
| Joined tests, parser, stage and deparser | pass | 17 runs pass (5 of them with the testbench's stage model), and the 32-beat full-rate run with that model fails only by the input stalls listed | `make test BLOCK=joined` |
| Cell area | under 45,000 um2 | 46,478 um2 on the xp cells, misses | `make synth BLOCK=parser` |
| Setup slack at 3.125 ns, slow corner, 80 ps uncertainty, before placement | no negative slack | worst 1,116 ps (a counter of the register file, from `i_phv_ready` against its 40 % input budget), 1,231 ps register to register | `make synth BLOCK=parser` |
| Lookup compare cycle, key select to the TCAM port register | within the cycle | 1,784 ps arrival, 1,231 ps slack | `make synth BLOCK=parser` |
| Lookup resolve cycle, TCAM port register to the stage state | within the cycle | 1,674 ps arrival, 1,337 ps slack | `make synth BLOCK=parser` |
| Paths from an input port to an output port | only the reset gating of the four handshakes | none other | `make synth BLOCK=parser` |
| RTL lines and branches hit | 90 % each | 740 of 740 lines, 259 of 259 branches, 4 constant functions and 1 constant branch excluded | `make coverage BLOCK=parser` |
| Cover points of the test plan | every bin hit | 24 of 24 points, every bin | `make coverage BLOCK=parser` |
| Proofs and covers | pass, each with its depth | 11 of 11: the output buffer and the ingress packet path in order, unchanged and unduplicated (k-induction depth 3), a beat leaving within 5 ready cycles (pdr), a COMMIT in exactly two access cycles and every other access in one (pdr), STATUS.DRAIN set exactly while a packet of the old generation is in the capture or the stages (pdr, with the window data and the TCAM results left free), no input-to-output path but the reset (structural), and four covers (depths 10, 12, 12 and 30) | `make formal BLOCK=parser` |
| Planted faults | 30, at most 2 waived | 29 killed, 1 waived (M22, proved equivalent by eqy as the parser test plan gives), 6 rows drawn again after area changes removed their lines, M07 and M33 the same fault | `make mutants BLOCK=parser` |
| Layout, unit by unit | every net routed, no DRC violation, no negative slack at WC and BC | output buffer and register file met (worst 8.3 ps setup at WC, 1.8 ps hold at BC); ingress, stage and checksum no result; TCAM and extraction over 40,000 cells with no reduced size, not run | `make pnr BLOCK=parser` |
| Gate-level checks | pass | reset from X (595 checks) and traffic from X (52) pass, top-level part not run | `make gls BLOCK=parser GLS_CHECKS="reset traffic"` |

Area and timing by unit and the gate-level checks are given under Synthesis
and Gate-level checks in Gerlach-DPRS parser design notes.

## Match-action stage

The match-action stage sits between the parser's PHV port and the deparser's.
It looks up a key from the PHV, runs the action that the lookup selects, and
passes the PHV on.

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

- A gateway on the bitmap and the error flag, and a 128-bit key of four
  containers looked up in two ways of 256 rows indexed by two CRC-8s.
- Actions of four byte-enabled ALU operations on the containers, bitmap set
  and clear masks and a new emit program index.
- Two stateful ALUs, each on its own array of 512 64-bit words, for counters,
  count-min sketches, Bloom filters and trackers.
- Two configuration banks swapped between PHVs, and register reads and writes
  ordered with the PHVs, at one PHV every two cycles.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, PHV handshake to `o_phv_valid`, idle stage | fixed, at most 12 cycles | 10 cycles over 30 PHVs, and 11 and 10 for a PHV one and two cycles behind another | `make test` (`ma/top/latency`) |
| Throughput, output always ready | one PHV every two cycles | 400 PHVs at 1.997 cycles each in, 2.000 out | `make test` (`ma/top/throughput`) |
| Input stalls at 100GbE wire pacing with register accesses running | none | none in 600 frames of 64 bytes (34 accesses), 600 frames of 64 to 9,216 bytes (1,271 accesses) and 60 frames of 9,216 bytes (481 accesses) | `make test` (`ma/top/wire_pace`) |
| Stage tests | pass | 60 runs (47 top-level, 13 unit) | `make test BLOCK=ma` |
| Cell area, the RAM tiles included | under 24,000 um2 | 22,552 um2 | `make synth BLOCK=ma` |
| Setup slack at 3.125 ns, slow corner, 80 ps uncertainty, before placement | no negative slack | worst 1,076 ps (an APB input into the action staging registers against its 40 % input budget), 1,513 ps register to register | `make synth BLOCK=ma` |
| Paths from an input port to an output port | only the reset gating of the three handshakes | none other | `make synth BLOCK=ma` |
| RTL lines and branches hit | 90 % each | 681 of 681 lines, 325 of 325 branches, 1 constant function and 1 unreachable default arm excluded | `make coverage BLOCK=ma` |
| Cover points of the test plan | every bin hit | 35 of 35 points, every bin | `make coverage BLOCK=ma` |
| Proofs and covers | pass, each with its depth | 7 of 7: `salu_slots` (k-induction depth 4), `salu_idle` (bounded, depth 14), `out_buffer` (k-induction depth 3), `ingress` (pdr, PHV data cut to a one-bit tag), and `salu_cover`, `out_cover` and `ingress_cover` (depths 14, 10 and 72) | `make formal BLOCK=ma` |
| Planted faults | 30, at most 2 waived | 31 rows: 30 killed, 1 waived (M18) | `make mutants BLOCK=ma` |
| Layout, unit by unit | every net routed, no DRC violation, no negative slack at WC and BC | key and register file met on the current configuration (worst 16.3 ps setup at WC, 4.7 ps hold at BC); output buffer and stateful ALUs met under the configuration before the hold buffers; match unit 3.1 ps short of setup at WC after two runs; ingress 108.2 ps short of setup at WC (first run); action has no result | `make pnr BLOCK=ma` |
| Gate-level checks | pass | RAM wrappers 8,272 checks, reset from X 4,234 and traffic from X 112, with no unknown control output, on the current netlist; six known-answer tests on the netlist before the shared container map | `make gls BLOCK=ma` |

Area by unit, the layouts and the gate-level checks are under Layout and
Gate-level checks in Gerlach-DPRS match-action stage design.

## Building and testing

The test command is:

```
make test
```

It builds the testbenches with Verilator and runs every test of the three
blocks and of the three joined, with the scapy and tshark checks.

`BLOCK=deparser`, `BLOCK=parser`, `BLOCK=ma` or `BLOCK=joined` runs one set,
and `BLOCK` picks the block of the other targets too: `make lint` (Verilator
`-Wall` and slang on the simulation and asap7 builds), `make elab` (Yosys
elaboration with latch, loop and driver checks), `make coverage` (the tests on
coverage builds, with the 90 % limits and the cover points), `make formal`,
`make mutants`, `make synth` (synthesis on asap7 with area and timing checks),
`make pnr` and `make pnr-sta` (unit layouts, and a unit's timing again) and
`make gls` (gate-level checks of a netlist). `make test COVERAGE=1` runs every
test once on coverage builds and keeps the data in `build/cov`, and `make
coverage-report` merges and checks the data that the last run left.

`make pnr` lays out every unit of every block in turn through the stock
OpenROAD flow, from `syn/pnr/config.mk` and one SDC per block, and fails if
any unit misses. Each block is over 40,000 cells, so it is laid out unit by
unit, and two deparser units at reduced sizes (the crossbar at `lanes4`, the
updater at `ip4sums0`) whose longest paths match the full size. `UNIT=<unit>`
lays out one unit. Layout in Gerlach-DPRS design gives the method and the
results, and the parser's and the stage's design notes give theirs.

`make synth` passes when the cell area is under the block's target, no input
port reaches an output port except through the reset of the handshakes, and
neither the worst nor the total setup slack at the slow corner before
placement is negative. Hold is not timed there because the clocks are ideal
before placement, and `make pnr` judges it.

`make mutants` plants each fault of the tables in `dv/mutants` in its own copy
of the tree and runs the test that its row names, with `+STOP_AT_FAIL`. A row
is killed only when its test fails or an assertion or cycle watchdog fires,
and a build error, a crash or a time-out fails the target. You can run single
rows with `python3 dv/mutants/mutants.py run --block deparser --only M02`.

## Tools

| Tool | Version | Used by |
|---|---|---|
| Verilator, with `verilator_coverage` | 5.052 | lint, test, coverage, mutants, gls |
| slang | 11.0.0 | lint |
| Yosys, with `read_slang` and yosys-abc | 0.69 | elab, formal |
| SymbiYosys, with bitwuzla and yices | 0.68, bitwuzla 0.8.2, yices 2.7.0 (one stage cover) | formal |
| eqy | git 3bee46b | the parser's M22 proof, outside CI |
| Python, with scapy | 3.11, scapy 2.8.0 | test |
| tshark | 4.4 (Debian package) | test |
| OpenROAD-flow-scripts, in `FLOW_HOME` | OpenROAD 26Q2 | synth, pnr, pnr-sta |
| Icarus Verilog | 13.0 | gls (reset and traffic parts) |
| clang++ | 14 | gls (top-level part) |

## CI

`.ci/run` installs tshark, ccache and scapy, starts `make formal` in the
background, runs `make lint` and `make elab` side by side, then `make test
COVERAGE=1` and `make coverage-report`, waits for the proofs and runs `make
mutants`. It sizes its jobs from `nproc` (a quarter of the cores for the
proofs, the rest for the tests, all of them for the planted faults) and prints
each phase's wall time. CI aims at 30 minutes on an 8-core machine. Each test
runs once, and a test that fails ends the run before the coverage figures are
read. `make pnr` and `make gls` stay outside CI.

`make test` builds every testbench on one make and runs every test on one
pool, and `make mutants` runs the three tables on one pool, the longest rows
first, with the C++ objects cached by ccache in `build/ccache`.

| Run of `.ci/run` | Conditions | Time | Result |
|---|---|---|---|
| Fresh clone, empty HOME, cold compiler cache, with `ma/top/swap_skid` and the stage's planted fault M32 | 8 cores, no other job, tools already installed | 677 s: lint and elab 9 s, tests with the proofs beside them 321 s, planted faults 342 s | passed: lint and elab of the three blocks, 160 test runs and the one listed expected failure (29 deparser, 54 parser, 60 stage, 17 joined), the coverage figures of the three blocks, 33 proofs, and 91 planted faults (89 killed, 2 waived) |
| Fresh clone, empty HOME, cold compiler cache, with the extended tests | 8 cores, no other job | 1,911 s: lint and elab 27 s, tests with the proofs beside them 1,016 s, planted faults 852 s | passed: lint and elab of the three blocks, 159 test runs and the one listed expected failure (29 deparser, 54 parser, 59 stage, 17 joined), the coverage figures of the three blocks, 33 proofs, and 90 planted faults (88 killed, 2 waived) |
| Fresh clone, empty HOME, cold compiler cache | 8 cores, no other job, tools already installed | 784 s: lint and elab 10 s, tests with the proofs beside them 381 s, planted faults 386 s | passed: lint and elab of the three blocks, 157 test runs and the one listed expected failure (29 deparser, 54 parser, 58 stage, 17 joined), the coverage figures of the three blocks, 33 proofs, and 90 planted faults (88 killed, 2 waived) |
| Fresh clone, empty HOME, cold compiler cache, documents changed since the 784 s run | 2 cores (pinned with `taskset`), beside a layout on six threads and testbench builds | 4,241 s: lint and elab 66 s, tests with the proofs beside them 1,781 s, planted faults 2,374 s | passed, with the same figures as the 784 s run |
| Fresh clone, empty HOME, cold compiler cache | 8 cores, beside a detailed routing on two threads and a synthesis on one | 862 s: lint and elab 12 s, tests with the proofs beside them 350 s, planted faults 495 s | passed: lint and elab of the three blocks, 155 test runs and the one listed expected failure (29 deparser, 52 parser, 58 stage, 17 joined), on the test list before the two `parser/top/cmd_stall` runs, the coverage figures of the three blocks, 33 proofs, and 90 planted faults (88 killed, 2 waived) |

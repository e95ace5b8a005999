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

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, PHV handshake to first output beat | fixed, at most 12 cycles | 10 cycles for P of 0, 63, 64, 132, 255 and H of 0, 42, 64, 192 | `make test` (`top/latency`) |
| Idle output cycles, back-to-back packets, 64 to 9,216 bytes, 0 to 128 pushed | 0 | 0 in 700,801 beats | `make test` (`top/zero_idle`) |
| Cell area, the 16 program table tiles included | under 40,000 um2 | 37,309 um2 | `make synth` |
| Setup slack at 3.125 ns, slow corner, before placement | no negative slack | worst 179 ps (APB read data, port to port), 1,306 ps register to register | `make synth` |
| Planted faults | 30, at most 2 waived | 30 of 30 killed | `make mutants` |

Area by unit from the same run, against the plan's budget rows:

| Unit | Area (um2) | Budget (um2) |
|---|---|---|
| `gdp_hdr_xbar` | 15,296 | 11,500 |
| `gdp_field_updater` with its three masked sums | 6,924 | 4,500 |
| `gdp_pkt_pipe` (PHV and metadata stage registers, patch write) | 6,794 | 6,000 |
| Tables and APB (`gdp_rf_1r1w` tiles 1,319, `gdp_apb_regs` 1,261, `gdp_prog_table` 406) | 2,986 | 2,800 |
| `gdp_valid_decoder` | 2,633 | 2,800 |
| `gdp_payload_merger` | 1,941 | 2,500 |
| `gdp_out_framer` | 735 | 1,500 |

The clock gates of the merger and framer were measured with the stock flow's
synthesis of each unit alone. That run uses `syn/config.mk` with `DESIGN_NAME`
set to the unit and is not part of `make synth`, so its figures differ from the
table above. Before is the design without those gates and without the updater's
stage structs, after is the design with them:

| Unit synthesized alone | Before (um2) | After (um2) |
|---|---|---|
| `gdp_field_updater` with its three masked sums | 6,922 | 6,889 |
| `gdp_payload_merger` | 2,070 | 1,735 |
| `gdp_out_framer` | 737 | 534 |

Timing before placement uses ideal clocks, no wire load and no reset paths, so
it is only a first check. No layout has been run.

## Building and testing

The test command is:

```
make test
```

It builds the unit and top-level testbenches with Verilator and runs every
test in `dv/unit` and `dv/top/tests.txt`, including the scapy and tshark
checks of the pcap suites. The other targets are `make lint` (Verilator
`-Wall` and slang on the simulation and asap7 builds), `make elab` (Yosys
elaboration with latch, loop and driver checks), `make synth` (the
OpenROAD flow's synthesis on asap7) and `make mutants` (the planted faults).
`.ci/run` installs tshark and scapy and runs lint, elab, test and mutants.

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with scapy
2.8.0, tshark and, for `make synth`, OpenROAD-flow-scripts in `FLOW_HOME`.

# Calistoga-LSR

Calistoga-LSR is label-switching IP for a carrier line card, on ASAP7 at 533 MHz. This is release
1.1, with two blocks: the MPLS engine `cal_top`, which switches four 100GbE receive streams by their
top label, and the next-hop resolver `cal_nhr_top`, which takes the engine's main output and resolves
each frame's next hop into a destination and an adjacency, with ECMP and fast reroute.

The engine's specification is [doc/interface.rst](doc/interface.rst), the resolver's
[doc/nhr_interface.rst](doc/nhr_interface.rst), the verification plan of both
[doc/verification.rst](doc/verification.rst) and the design review record
[doc/design_review.rst](doc/design_review.rst). The tools that run each step are named in
[tools/](tools/README.rst).

## MPLS engine

The engine takes four 100GbE receive streams on one 1,024-bit segmented bus, looks up each frame's
top label in a direct-indexed incoming label map (ILM) of 65,536 entries, swaps, pushes or pops
labels, and hands the frames to the traffic manager on a bus of the same kind. Frames that need
software leave on a punt port. Software updates the ILM in transactions that take effect from an
exact packet sequence number.

```
             +-----------+  beats   +-------------+  beats   +-----------+  out_*
 in_* ------>|  ingress  |--------->| data buffer |--------->|  editor   |--------> traffic manager
 4 x 32 B    |  contract |          | 256 beats   |          | steer,    |
             |  parser   | keys     +-------------+  results | rewrite,  | punt lanes +-----------+  punt_*
             |  admission|-----+                      +----->| realign,  |----------->| exception |-------->
             +-----------+     v                      |      | pack      |  events    | punt queue|
                   |    +--------------+  +---------+ |      +-----------+----------->| counters  |
                   |    | lookup sched |->| ILM rep |-+                               +-----------+
                   |    | pipe 0 and 1 |->| 0 and 1 |                                     |
                   |    +--------------+  +---------+                                     |
                   |            ^ progress    ^ writes                                    |
                   |    +--------------------------+   commands  +-----------------+      |
                   +--->|      update engine       |<------------| AXI4-Lite regs  |<-----+
              seq, epoch +--------------------------+  status     +-----------------+
```

### Ports and configuration

The top level is `cal_top` in [rtl/cal_top.sv](rtl/cal_top.sv), with flat ports. The file list of the
shipped build is [rtl/cal_rtl.f](rtl/cal_rtl.f). Every port is synchronous to `clk`.

| ports | direction | what they carry |
|---|---|---|
| `clk`, `rst` | in | one clock and one synchronous active-high reset |
| `in_*` | in | segmented input bus: four 32-byte segments with valid, start, end, empty, error and source port |
| `out_*`, `out_ready` | out, ready in | main output with the same fields, plus next hop and IP TTL metadata |
| `punt_*`, `punt_ready` | out, ready in | punt port with the same fields, plus the punt cause |
| `s_axi_*` | slave | AXI4-Lite, 12-bit address, 32-bit data |
| `irq` | out | sticky cause interrupt |

| parameter | default | meaning |
|---|---|---|
| `ILM_ENTRIES` | 65,536 | ILM entries, a power of two from 4,096 to 65,536 |

The register map and the command words are in the specification, and software includes the
generated header [sw/cal_regs.h](sw/cal_regs.h).

### Features

- Segmented input bus with two frame starts a beat, contract checking at the input (end without
  start, error outside a frame, third start, start or short segment inside a frame) with hunting.
- Admission with data buffer, frames-in-flight and key FIFO reservation. The sequence number, epoch
  and block base are bound when the header has been parsed.
- Header parse across segments and beats: two VLAN tags, EtherType match, label stack to depth four.
- Two lookup pipes by sequence parity, key FIFOs with a reserved write slot every 16 cycles, index and
  range checks, result FIFOs and an ordered merge.
- Two ILM replicas of fakeram7_2048x39 columns (control words and two slots), slot selection by the
  frame's epoch, registered address and read data.
- Transactions: BLOCK, STAGE, COMMIT and ABORT through a 16-entry command FIFO. A commit takes
  effect at an exact sequence boundary, and its retire pass overlaps the next transaction with fold.
  Transactions hold up to 256 entries, with poisoning and abort, and a clear sweep runs after reset.
  The update engine is the transaction core (`cal_txn_core`) that the resolver shares, with the
  engine's own label decode and write port.
- Editor: SWAP, SWAP_PUSH1, SWAP_PUSH2, and POP above and of the bottom label, with TTL and TC by
  uniform or pipe mode. Bytes are realigned across segments and beats with two frames a beat, and a
  packer sends at most two starts a beat under output ready.
- Exception attribution with one cause per discarded or punted frame, 64-bit counters, a sticky first
  cause in input order with interrupt, and a 128-beat punt queue with per-frame release and rollback,
  which packs a punted frame of n segments into ceil(n/4) queue beats in whatever lane it arrives.
- AXI4-Lite register block. The C register header is generated from the RTL package by
  `sw/gen_regs.py`, and `make lint` fails when the committed header differs from its output.

### Memories

Every memory over 4,096 bits is built from single-port fakeram7 macros, whose signal pins sit far
enough apart for the router (1.776 um on fakeram7_2048x39, 0.528 um on fakeram7_256x34). Arrays of
4,096 bits or less stay in flops. The two-port memories write one word and read one in every cycle
from two banks of fakeram7_256x34, in one of two ways:

| memory | size | banks | macros |
|---|---|---|---|
| data buffer | 256 beats of 1,076 bits | by address parity, holding register (`cal_rf_2p`) | 64 |
| result FIFO, per pipe | 256 results | by address parity, holding register (`cal_rf_2p`) | 10 |
| punt queue, per lane | 128 rows of 271 bits | two full-depth banks and a bank map (`cal_rf_2p_mapped`) | 16 |
| transaction logs, two | 256 indices of 16 bits each | flops, 4,096 bits each (`cal_rf_2p`) | none |
| ILM replicas and shadow | see the specification | fakeram7_2048x39 columns (`cal_sram_sp`) | 27 at 4,096 entries |

The block has 148 fakeram7_256x34 macros, and 27 fakeram7_2048x39 at 4,096 entries (`make synth`).

- Parity banks. A write whose bank is being read waits one cycle in a holding register, and a read
  of the held address is answered from it. The held write needs its bank in the next cycle, so
  reads must keep off that bank for one cycle. A FIFO keeps this rule because its reads and writes
  step through the addresses, and the next read is always in the other bank.
- Mapped banks. Each bank holds every address, and a write goes to the bank that the read of its
  cycle leaves free. A map of one bit per address names the bank with the newer copy. Neither
  access ever waits, whatever the addresses. The punt queue needs this, because a lane reads and
  writes rows that skip (frames of two segments put lane 0 on every second row), so parity banks
  would meet a busy bank in every cycle. The map is reset with the queue.

The wrappers keep their read latency of one cycle, so no latency figure of the block changes.

### Results

Figures measured on this tree, each with the make target that produced it. Targets are the
customer's. Throughput counts each frame's bus length plus 20 bytes of preamble and gap.

| figure | target | measured | make target |
|---|---|---|---|
| throughput, every frame pushing two labels, 18 sizes from 64 to 9,216 bytes (64, 65, 89 included) | 400 Gb/s, no loss | 399.9 to 400.1 Gb/s delivered for 400.0 offered, no frame lost | `throughput` |
| start of frame in to start of frame out, unblocked, same 18 sizes | at most 32 cycles | at most 20 cycles | `latency` |
| queueing wait after four 9,216-byte frames, then 64-byte (89-byte) frames at full bus rate pushing two labels | reported, no target | at most 198 (191) cycles, no frame lost | `latency` |
| slot writes under 400 Gb/s of 64-byte frames, transactions of 256, 4 and 1 entries | at least 10 M/s | 69.1, 56.8 and 32.0 M/s | `update-rate` |
| commit effective after reaching the FIFO head with the previous transaction retired | at most 64 cycles | at most 11 cycles over 200 commits | `commit-latency` |
| clear sweep after reset | `CMD_STATUS.sweep_busy` clear `ILM_ENTRIES`/8 + 3 cycles after `rst` falls | back-to-back `CMD_STATUS` reads, in cycles after the first edge with `rst` low: the last read showing it set issued at 508 and the first showing it clear returned at 516 at 4,096 entries, 8,188 and 8,196 at 65,536 | `test` (`txn_sweep_length`, `txn_sweep_length_full`) |
| synthesis at 533 MHz (1,876 ps), ASAP7 slow corner, 65,536 entries | met | estimated slack +28 ps, 238,424 cells, 544 macros | `synth` |
| the same at 4,096 entries | met | estimated slack +34 ps, 225,114 cells, 175 macros | `synth` |
| layout of the whole block at 4,096 entries, setup and hold at WC and BC after detailed routing | no negative slack | met: WC setup +60.1 ps, hold +57.9 ps; BC setup +453.5 ps, hold +18.2 ps; 496,562 standard cells, 175 macros, die 456,283 um2 | `pnr` |
| layout routing, whole block | every net routed, no router DRC violation | met: 0 open nets, 0 DRC violations | `pnr` |
| layout routing, data buffer alone (`cal_dbuf`, 64 macros) | every net routed, no router DRC violation | met: 0 open nets, 0 DRC violations (hold missed, see known issues) | `pnr-units` (`pnr-unit-cal_dbuf`) |

The update rate and the commit latency are measured at the ports. The rate is limited by the
testbench's one-at-a-time register writes, so it is a lower bound, and the commit figure includes a
register read, so it is an upper bound. The synthesis slack is the tool's estimate after buffering.
The layout slacks are those of the flow's final reports, after detailed routing. Every layout with
the two-bank storage routed with no open net and no DRC violation, and hold is what detailed routing
moves. Hold is repaired with 60 ps in hand (`syn/config.mk`) after the clock tree and after global
routing, and once more on the extracted wires of the routed design. Before that last repair this
tree's layout misses hold by 41.1 ps on 16 paths from the punt queue's output register to
`punt_data`, because the clock wires that detailed routing lays move the latency of the port clock.
The layout took 22 minutes on 4 threads.

Verification results, also on this tree:

| check | target | result | make target |
|---|---|---|---|
| lint (Verilator `-Wall`, slang) at both sizes, register header | clean, every waiver with a reason | clean | `lint` |
| synthesis lint | no unintended latch, loop, undriven or multiply driven net | no latch, loop, undriven or multiply driven net | `elab` |
| reference model checks, unit and top-level tests | all pass | all 115 pass | `test` |
| line and branch coverage of `rtl/` in Verilator, over the engine's tests | 90 % of lines and of branches, every exclusion with a reason, every cover point reached | 98.4 % of line points (1,124 of 1,142), 98.2 % of branch points (1,273 of 1,296), 8 exclusions with reasons, every cover point reached | `coverage` |
| mutants (30 drawn and 1 targeted deliberate test bug, in copies; M19 left the table when its line moved into a shared module, and M32 was drawn; M05, M20 and M30 left when the punt queue's placement was rewritten, and M33 to M35 were drawn) | every row killed, at most two waived with a reason | 31 of 31 killed | `mutants` |
| proofs at 16 entries, with reset in any cycle and refused pushes | full proofs, or bounded with the depth stated | full proofs of result order, progress, commit atomicity, defined operations, command FIFO order with the refusal rule, and committed content; `commit` bounded to depth 21 | `formal` |
| punt queue placement at 8 and at 128 rows: distinct lane memories, rows filled before the next opens, and ceil(n/4) rows for each kept punted frame | full proofs, or bounded with the depth stated | full proofs by k-induction at depth 8 | `formal` |
| editor punt buffer (8 segments) and event queue (8 events) | full proofs, or bounded with the depth stated | never exceeded, checked from reset to depth 11; a full punt buffer is reached | `formal` |
| Murphi models of the transaction protocol | no error, each run within five minutes | no error found (3,217,076 and 83,993 states) | `model` |
| random test, four seeds | all pass | 8.46 M frames in 27.1 M cycles with 96 resets in mid-traffic, all pass | `random-long` |
| synthesized netlist at 4,096 entries, `commit_traffic` against the model from unknown values | passes | passes, 4,111 frames, tshark checked 3,921 forwarded frames; `exc_punt_fill` and `exc_punt_sizes` on the same netlist also pass, tshark checked 28 and 1,389 punted frames | `gate-sim` (`GATE_TEST=exc_punt_fill`, `GATE_TEST=exc_punt_sizes`) |
| synthesized netlist started from unknown values | every control output known after reset | every control output known in 2,000 cycles after reset, with idle inputs at 0 and at X; a copy with `irq` left unknown is reported | `gate-reset` |
| synthesized netlist against the RTL | equivalent | equivalent (exit 0), 175 macros compared at their pins | `equiv-synth` |
| routed netlist that `make pnr` writes, against the RTL | equivalent | equivalent (exit 0), 175 macros compared at their pins, tap cells left out | `equiv` |

Every row above was measured on this tree, after the punt queue's placement was changed to pack
each frame into ceil(n/4) beats, except `random-long`, which was last run before the move to
two-bank storage, and `model`, whose models have not changed since they were run. The netlists of `gate-sim`, `gate-reset`,
`equiv-synth` and `equiv` are those of this tree's `synth` and `pnr` runs.

## Next-hop resolver

The next-hop resolver is the IP's first companion block. It sits between the engine's main output
and the traffic manager and turns each frame's 16-bit next hop into a destination (12 bits), an
adjacency (16 bits) and a backup flag. A next hop names a path or an ECMP group, and a group picks
one of its paths by a CRC-32 flow hash through its bucket array. Each path has a primary and a
backup, chosen by a protection state that hardware events set down within two cycles. Software
changes next hops in transactions that take effect from an exact sequence number in both pipes, so
group changes are hitless. The specification is [doc/nhr_interface.rst](doc/nhr_interface.rst).

```
 in_* ---->+-----------+  beats  +-----------+  beats   +-----------+---> out_* (dest, adj,
 (engine's | ingress   |-------->| data FIFO |--------->|  output   |     backup)
  out_*)   | contract, |         | 64 beats  |          | attach,   |
 in_ready <| windows,  |         +-----------+  results | drop, hold|---> frame ends
           | numbering |--+                      +----->+-----------+         |
           +-----------+  | windows              |                            v
                 |     +-------+ requests +---------------+          +-----------------+
                 |     | hash  |--------->| lookup sched, |<-- down --| protection state|<-- prot_*
                 |     +-------+          | pipe 0 and 1: |   bits    +-----------------+
                 |                        | NH, buckets,  |                   ^
                 |                        | paths, select |                   | DOWN, UP
                 |                        +---------------+                   |
                 | seq, epoch                 ^ writes, rd_next               |
                 |        +----------------------------------+  commands  +-----------------+
                 +------->| update engine (shared txn core)  |<-----------| AXI4-Lite regs, |<-- s_axi_*
                          +----------------------------------+  status    | counters, STICKY|--> irq
                                                                          +-----------------+
```

### Ports and configuration

The top level is `cal_nhr_top` in [rtl/nhr/cal_nhr_top.sv](rtl/nhr/cal_nhr_top.sv), with the file
list [rtl/nhr/cal_nhr.f](rtl/nhr/cal_nhr.f). Its input ports connect port for port to the engine's
main output (`out_nh` to `in_nh`).

| ports | direction | what they carry |
|---|---|---|
| `clk`, `rst` | in | one clock and one synchronous active-high reset |
| `in_*`, `in_ready` | in, ready out | the engine's output bus: four 32-byte segments with valid, start, end, empty, error, port, next hop and TTL metadata |
| `out_*`, `out_ready` | out, ready in | the same bus with `out_dest`, `out_adj` and `out_backup` on start segments, TTL metadata and port passed through |
| `prot_valid`, `prot_group` | in | four protection event lanes, a 10-bit group each, no ready |
| `s_axi_*` | slave | AXI4-Lite, 12-bit address, 32-bit data |
| `irq` | out | STICKY and protection event interrupt |

| parameter | default | meaning |
|---|---|---|
| `NH_ENTRIES` | 16,384 | next-hop table entries, a power of two from 4,096 to 65,536 |
| `BUCKETS` | 16,384 | bucket table entries, a power of two from 4,096 to 65,536 |
| `PATHS` | 4,096 | path table entries, a power of two from 2,048 to 65,536 |

The register header is [sw/cal_nhr_regs.h](sw/cal_nhr_regs.h), generated by the same script as the
engine's and checked by `make lint`.

### Features

- The engine's contract checker with one-segment frames of 29 bytes and more allowed, a 64-beat data
  FIFO, header windows of the first three segments, up to three windows completing in one beat, and
  numbering and epoch binding when a window completes, so a stalled output holds up no commit.
  `in_ready` comes from a flop and limits the data FIFO and the frames in flight to 120.
- A flow hash over two VLAN tags, the label stack to depth eight with the entropy label, IPv4 and IPv6
  addresses, protocol, flow label and TCP and UDP ports, or the MAC addresses of other EtherTypes,
  with field groups and a seed from registers. CRC-32 over a 512-bit key, two frames a cycle in four
  stages.
- Two pipes by sequence parity with key FIFOs, a reserved write slot every 16 cycles, NH read with
  slot selection by epoch, bucket read at the group's base with the hash's low k bits, path read and
  protection select. Every frame passes every stage, and an ordered merge restores global order.
- Transactions on the shared transaction core of the engine (command FIFO, sequencer, boundary,
  retire with fold, two logs, abort, 256-entry limit, shadow, sweep), with the drain rule: RETIRED
  only once every frame numbered below the boundary has completed its path read, empty commits
  included. BUCKET and PATH writes and DOWN and UP commands execute in command order.
- 1,024 protection groups with down bits and event flags, four event lanes, every group down after
  reset, UP refused while a group's event flag is set.
- Drop causes CONTRACT, NH_RANGE, NH_MISS, BUCKET_INVALID, PATH_INVALID and PATH_DOWN, each frame
  removed segment by segment with one cause, the last segment of an open frame held until its next
  segment or abort arrives, and three frame ends a cycle counted.
- 64-bit counters, STICKY first cause in input order, protection windows and interrupt, on the
  engine's AXI4-Lite slave, counter bank and sticky logic, shared by parameters.

### Results

Figures measured on this tree at the test sizes (`NH_ENTRIES` and `BUCKETS` 4,096, `PATHS` 2,048),
each with the make target that produced it. Targets are the customer's and the resolver plan's.
Throughput counts each frame's bus length plus 20 bytes, at the engine's input (the frame before its
two pushed labels), as the engine's figure does.

| figure | target | measured | make target |
|---|---|---|---|
| throughput at the engine's 18 frame sizes from 64 to 9,216 bytes, as the engine emits them pushing two labels (8 bytes longer) | 400 Gb/s, no loss, `in_ready` never low while `out_ready` is high | 400.2 to 400.4 Gb/s offered and delivered, no frame lost, `in_ready` never low | `nhr-throughput` |
| start of frame in to start of frame out, unblocked, same 18 sizes | at most 32 cycles | at most 22 cycles | `nhr-latency` |
| table writes under 400 Gb/s of 72-byte frames, NH stages and plain writes mixed | at least 10 M/s | 28.8 M/s | `nhr-update-rate` |
| commit effective, from the COMMIT write to COMMITTED read | at most 64 cycles | at most 7 cycles over 200 commits | `nhr-commit-latency` |
| event effective at the select stage | at most 4 cycles, 2 by the specification | from t + 2 over 80 events | `nhr-event-latency` |
| hash balance, 65,536 flows, groups of 2, 4, 8 and 16 paths with equal bucket counts, and 3 to 15 paths at k = 12 | every path within 10 % of the mean | worst 7.5 % (16 paths), at most 4.4 % at k = 12 | `nhr-hash-balance` |
| clear sweep after reset | `CMD_STATUS` bit 16 clear max(`NH_ENTRIES`/8, `BUCKETS`, `PATHS`) + 7 cycles after `rst` falls | the first `CMD_STATUS` read showing it clear returned 4,104 cycles after the first edge with `rst` low when the max is 4,096, 8,200 when it is 8,192 | `test` (`sweep_length`, `sweep_length_wide`) |
| synthesis at 533 MHz (1,876 ps), ASAP7 slow corner, 16,384/16,384/4,096 | met | estimated slack +38 ps, 197,369 cells, 125 macros | `synth-nhr` |
| the same at 4,096/4,096/2,048 | met | estimated slack +54 ps, 194,558 cells, 85 macros | `synth-nhr` |
| layout at 4,096/4,096/2,048, setup and hold at WC and BC after detailed routing | no negative slack | met: WC setup +60.9 ps, hold +41.1 ps; BC setup +440.7 ps, hold +14.0 ps; 319,230 standard cells, 85 macros, die 298,104 um2 | `pnr-nhr` |
| layout routing | every net routed, no router DRC violation | met: 0 open nets, 0 DRC violations | `pnr-nhr` |

We lay out the resolver whole at its layout size. Hold is repaired with 20 ps in hand after the clock
tree and after global routing, and once more on the routed wires, as for the engine. The port clock
takes one latency for both corners, so every port path carries 250 to 300 ps of extra hold padding.

The update rate is limited by the testbench's one-at-a-time register writes, so it is a lower bound,
and the commit figure includes a register read, so it is an upper bound. The event figure is read at
the ports from the frames that use the backup, with the select stage at `w + 18` as the specification
gives it. The sweep figures include the register reads that observe it.

| check | target | result | make target |
|---|---|---|---|
| lint (Verilator `-Wall`, slang) at both sizes, register header | clean, every waiver with a reason | clean | `lint` |
| synthesis lint | no unintended latch, loop, undriven or multiply driven net | no latch, loop, undriven or multiply driven net | `elab` |
| model checks, unit testbenches (ingress and output, hash, lookup and protection, update engine, registers) and 50 top-level tests and the chained test | all pass | all pass | `test` (`test-nhr`, `unit-nhr`) |
| proofs at 16 next hops: commit atomicity and order on the shared transaction core, drain rule, boundary within 200 cycles, protection select | full proofs, or bounded with the depth stated | full proofs by k-induction at depth 2; the bound under the stated latency assumption (see known issues) | `formal` |
| Murphi model of the drain rule | no error, each run within five minutes | no error found (68,956 states); each of three broken variants fails | `model` |
| line and branch coverage of `rtl/nhr` and the engine units it instantiates, in Verilator, over the resolver's tests | 90 % of lines and of branches, every exclusion with a reason, every cover point reached | 98.3 % of line points (1,353 of 1,377), 98.4 % of branch points (1,940 of 1,971), 19 exclusions with reasons, all 22 cover points reached | `coverage` |
| mutants drawn in the resolver's own units (N01 to N31, deliberate test bugs each planted in a copy; N19 left the table because it did not build, and N31 was drawn) | every row killed, at most two waived with a reason | 30 of 30 killed, none waived | `mutants` |
| synthesized netlist at 4,096/4,096/2,048, `random_1` against the model from unknown values | passes | passes, 14,975 input beats, tshark checked 3,910 frames | `gate-sim-nhr` |
| synthesized netlist started from unknown values | every control output known after reset | every control output known after reset, with idle inputs at 0 and at X; a copy with `irq` left unknown is reported | `gate-reset-nhr` |
| synthesized netlist against the RTL | equivalent | equivalent (exit 0), 85 macros compared at their pins | `equiv-synth-nhr` |
| routed netlist that `make pnr-nhr` writes, against the RTL | equivalent | equivalent (exit 0), 85 macros compared at their pins, tap cells left out | `equiv-nhr` |

## Known issues

### MPLS engine

- Under other work on the machine (load average 15 to 40) the editor's `punt` bound, the engine's
  `order` proof and the resolver's `nhr_atomic` can run past their time limits, and each passed when
  run again alone. In the last `.ci/run` they passed in 190 s, 226 s and 50 s.
- Laid out alone, the data buffer routes clean but misses hold (BC -110 ps, WC -2.85 ps at its
  own read-data ports), because hold repair stopped at its limit of 9,428 buffers. The unit run was
  made before the hold margin was set, and of `make pnr-units` only `pnr-unit-cal_dbuf` was run.
- The command-level commit rule (a frame reads the content committed before its number) is joined
  from three full proofs (`fifo`, `content`, `atomic`) by an argument in
  [dv/formal/README.rst](dv/formal/README.rst), not by one proof. The direct `commit` task is bounded
  to depth 21. The 256-entry limit cannot be reached at 16 entries, so its refusal rests on
  simulation.
- The editor's punt buffer and event queue bounds are checked to depth 11 from reset, not proved for
  all time. A fault that slows the event queue to two events a cycle is first caught at step 12.
  Assertions guard both bounds in every test.
- The Murphi pipeline model runs ten frames a run and checks deadlock, not progress under unbounded
  traffic. Neither model covers the clear sweep, and the pipeline model leaves out BLOCK, refusals
  and the 256-entry limit.
- `STICKY` is checked against the model's exact value after a clear or reset with no frame in flight.
  After a clear under traffic, and in tests whose output stalls lose frames the model cannot see,
  the tests accept any cause the model allows.
- In the random test's epochs with random `out_ready`, the ports cannot show which frames were
  refused at admission, so those epochs send no frame headed for drop, no MAC error and no contract
  violation. No test holds back both outputs at once while punted frames arrive.
- After reset the data of every output segment and the port of punt segments stay unknown until
  the first frame passes, in the RTL and in the netlist. The specification gives them meaning only on
  valid segments (the port only on start segments), and every control output is known.
- Most top-level tests run at 4,096 entries. Only the tests ending in `_full` run at 65,536.
- The queueing wait after a jumbo burst (up to 198 cycles) is larger than the plan's estimate of
  about 46 cycles, because the measured burst is four MACs of queued short frames at the full bus
  rate. It is reported, not a target.

### Next-hop resolver

- The boundary bound proof assumes that every frame completes its path read within 198 cycles of
  being numbered, and so proves the specification's 200 cycles. The pipes give at most 144 cycles by
  an argument from the latency table and the in-flight limit, not by a proof, and a bound checker
  asserts the 144 cycles, and the 200-cycle bound, in every resolver test. The atomicity proof's
  invariant that the two sweeps run in lockstep holds at its sizes only, where the three tables take
  equally long to sweep.
- The synthesis margin is small (+38 ps at the default size and +54 ps at the layout size, estimated
  after buffering, and -205 ps and -243 ps before it, `synth-nhr`). The worst unbuffered paths run
  from the data FIFO's read pointer through its bank select to the address pins of its 33 macros in
  a bank, and from the merge's pipe pointer through the output's element walk into its element
  buffer. The layout meets setup with +60.9 ps at WC.
- `CMD_STATUS` level can exceed the FIFO depth by up to 15, because the write queues report landing
  only as a whole and a write counts until both queues have drained. The specification states it.
- The `planted` test switches off the proof properties' checker once it plants values that no command
  could write, because that checker follows the tables through commands. Every other bound checker
  stays on. The simulator warns in every resolver run that the backdoor adds a second writer to the
  macro models.
- No simulation test puts a protection change or a table write inside a frame's window while the
  output is stalled for long, so the model's caps on those windows (200 cycles from numbering, which
  the specification's boundary bound implies) are checked by the model's own directed checks only.
- The unit testbench of the resolver's update engine checks against a model of its own, which was
  written alongside the RTL and so is not independent of it. The top-level tests, against the
  reference model, are.
- Where a plain write or a protection command lands at a time the ports cannot fix, the model
  accepts the old or the new result for the frames in that window, so those frames are checked
  against two outcomes.
- The specification gives no maximum frame length at the resolver's input. The tests send up to
  9,224 bytes.
- The two-port memories use 256-word macros for banks of 128 words (32 in the resolver's data FIFO),
  so half of each macro, or more, is unused. A smaller macro would need another layout run.

## Building and testing

The test command is

```
make -k -j"$(nproc)" versions lint test elab
make -k coverage formal mutants
```

`.ci/run` installs what the checks need (tshark from Debian, Scapy from PyPI in a virtual
environment under `build/`) and runs the test command, so CI runs `lint`, `test`, `elab`, `coverage`,
`formal` and `mutants`. The other targets below run outside CI. `make model` needs
Rumur (Debian package `rumur`), and the layout and gate-level targets need OpenROAD-flow-scripts in
`FLOW_HOME`.

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the engine's shipped build at 65,536 and 4,096 entries and on the resolver's at its default and test sizes, and the check of both register headers |
| `elab` | synthesis lint of both blocks at the same sizes: no latch, combinational loop, undriven or multiply driven net |
| `test` | the reference model's own checks, unit testbenches of the ingress, the update engine, the two-port RAM wrappers and the punt queue, and every top-level test of `dv/tb/tests.txt`, in the simulator with assertions on and random initial state; tshark checks the output label stacks. Also the resolver's model checks, unit testbenches and top-level tests (`test-nhr`, `unit-nhr`, see below) |
| `coverage` | the top-level and unit tests of each block in Verilator, line and branch coverage of each block's RTL, each held to 90 % on its own |
| `formal` | SymbiYosys proofs of the engine and the resolver at 16 entries, the editor buffer bounds and the punt queue placement (see [dv/formal/README.rst](dv/formal/README.rst)) |
| `mutants` | the 60 rows of `dv/mutants/mutants.tsv` (30 for each block) and the targeted rows of `dv/mutants/targeted.tsv`, deliberate test bugs each planted in a copy and run against its test |
| `model` | the two Murphi models of the transaction protocol and the model of the resolver's drain rule |
| `throughput`, `latency`, `update-rate`, `commit-latency` | the target measurements, reported in `build/reports/` |
| `random-long` | the random test on four seeds of about two million frames each |
| `test-nhr`, `unit-nhr`, `test-chain` | the resolver's model checks and top-level tests of `dv/nhr/tb/tests.txt`, its unit testbenches, and the engine feeding the resolver, each checked by its own model (all part of `test`) |
| `nhr-throughput`, `nhr-latency`, `nhr-update-rate`, `nhr-commit-latency`, `nhr-event-latency`, `nhr-hash-balance` | the resolver's target measurements (`nhr-measure` runs them all), reported in `build/reports/` |
| `tb-nhr-verilator`, `test-nhr-verilator` | the resolver's testbench built and run in Verilator |
| `synth` | synthesis and timing of the whole engine at 65,536 and 4,096 entries, and of the resolver (`synth-nhr`) at its default and layout sizes |
| `pnr` | synthesis at 4,096 entries, then placement and routing of the whole engine under the stock OpenROAD flow from [syn/config.mk](syn/config.mk) and [syn/cal_top.sdc](syn/cal_top.sdc); `pnr-units` lays out unit by unit from the same config |
| `gate-sim`, `gate-reset` | the engine's synthesized netlist at 4,096 entries in the simulator: one top-level test against the reference model, and reset from unknown values |
| `equiv`, `equiv-synth` | the engine's routed (or synthesized) netlist proved equal to the RTL at 4,096 entries |
| `pnr-nhr`, `gate-sim-nhr`, `gate-reset-nhr`, `equiv-nhr`, `equiv-synth-nhr` | the same for the resolver at its layout size, from [syn/nhr_config.mk](syn/nhr_config.mk) and [syn/cal_nhr_top.sdc](syn/cal_nhr_top.sdc) |

Most engine tests run at 4,096 entries, and the tests whose names end in `_full` run it at 65,536.
The resolver's tests run at `NH_ENTRIES` and `BUCKETS` 4,096 and `PATHS` 2,048 unless a test sets
other sizes. The engine's layout runs the ILM at 4,096 entries, from the same config and SDC as
every other run, and the resolver's runs at 4,096 next hops and buckets and 2,048 paths, from its own
config and SDC.

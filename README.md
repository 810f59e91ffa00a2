# Calistoga-LSR

Calistoga-LSR is an MPLS label-switching engine for a carrier line card. It takes four 100GbE receive
streams on one 1,024-bit segmented bus, looks up each frame's top label in a direct-indexed incoming
label map (ILM) of 65,536 entries, swaps, pushes or pops labels, and hands the frames to the traffic
manager on a bus of the same kind. Frames that need software leave on a punt port. Software updates
the ILM in transactions that take effect from an exact packet sequence number. The target is ASAP7
at 533 MHz. The specification is [doc/interface.rst](doc/interface.rst) and the design review record
is [doc/design_review.rst](doc/design_review.rst).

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

## Features

- Segmented input bus with two frame starts a beat, contract checking at the input (end without
  start, error outside a frame, third start, start or short segment inside a frame) with hunting.
- Admission with data buffer, frames-in-flight and key FIFO reservation; sequence number, epoch and
  block base bound when the header has been parsed.
- Header parse across segments and beats: two VLAN tags, EtherType match, label stack to depth four.
- Two lookup pipes by sequence parity, key FIFOs with a reserved write slot every 16 cycles, index and
  range checks, result FIFOs and an ordered merge.
- Two ILM replicas of fakeram7_2048x39 columns (control words and two slots), slot selection by the
  frame's epoch, registered address and read data.
- Transactions: BLOCK, STAGE, COMMIT and ABORT through a 16-entry command FIFO; commit at an exact
  sequence boundary; retire pass overlapping the next transaction with fold; 256-entry limit,
  poisoning and abort; clear sweep after reset.
- Editor: SWAP, SWAP_PUSH1, SWAP_PUSH2, POP above and of the bottom label with TTL and TC by uniform
  or pipe mode; byte realignment across segments and beats with two frames a beat; a packer with at
  most two starts a beat and output ready.
- Exception attribution with one cause per discarded or punted frame, 64-bit counters, sticky first
  cause and interrupt, and a 128-beat punt queue with per-frame release and rollback.
- AXI4-Lite register block; the C register header [sw/cal_regs.h](sw/cal_regs.h) is generated from
  the RTL package by `sw/gen_regs.py`.

## Running

The test command is

```
make -k -j"$(nproc)" versions lint test elab
make -k coverage formal mutants
```

`.ci/run` installs what the checks need (tshark from Debian, Scapy from PyPI in a virtual
environment under `build/`) and runs it. The tools are named only in [tools/](tools/README.rst).

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the shipped build at 65,536 and 4,096 entries |
| `elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `test` | unit testbenches of the ingress and update engine, and every top-level test of `dv/tb/tests.txt`, in the simulator with assertions on and random initial state; tshark checks the output label stacks |
| `coverage` | the same tests in Verilator, line and branch coverage of `rtl/` |
| `formal` | SymbiYosys proofs of commit atomicity and ordering at 16 entries |
| `mutants` | the 30 rows of `dv/mutants/mutants.tsv`, each planted in a copy and run against its test |
| `model` | the two Murphi models of the transaction protocol (outside CI) |
| `throughput`, `latency`, `update-rate`, `commit-latency` | the target measurements, reported in `build/reports/` |
| `synth` | synthesis and timing of the whole block at 65,536 and 4,096 entries |

Most tests run the block at 4,096 entries, and the tests whose names end in `_full` run it at
65,536.

## Results

Figures measured on this tree, each with the make target that produced it. Targets are the
customer's. Throughput counts each frame's bus length plus 20 bytes of preamble and gap.

| figure | target | measured | make target |
|---|---|---|---|
| throughput, every frame pushing two labels, 18 sizes from 64 to 9,216 bytes (64, 65, 89 included) | 400 Gb/s, no loss | 399.9 to 400.1 Gb/s delivered for 400.0 offered, no frame lost | `throughput` |
| start of frame in to start of frame out, unblocked, same 18 sizes | at most 32 cycles | at most 20 cycles | `latency` |
| queueing wait after four 9,216-byte frames, then 64-byte (89-byte) frames at full bus rate pushing two labels | reported, no target | at most 198 (191) cycles, no frame lost | `latency` |
| slot writes under 400 Gb/s of 64-byte frames, transactions of 256, 4 and 1 entries | at least 10 M/s | 69.0, 56.8 and 32.0 M/s | `update-rate` |
| commit effective after reaching the FIFO head with the previous transaction retired | at most 64 cycles | at most 11 cycles over 200 commits | `commit-latency` |
| clear sweep after reset | `ILM_ENTRIES`/8 cycles | 512 cycles at 4,096 entries, 8,192 at 65,536 | `test` (`txn_sweep_length`) |
| synthesis at 533 MHz (1,876 ps), ASAP7 slow corner, 65,536 entries | met | estimated slack +41 ps, 190,849 cells, 463 macros | `synth` |
| the same at 4,096 entries | met | estimated slack +25 ps, 184,591 cells, 94 macros | `synth` |

The update rate and the commit latency are measured at the ports. The rate is limited by the
testbench's one-at-a-time register writes, so it is a lower bound, and the commit figure includes a
register read, so it is an upper bound. The synthesis slack is the tool's estimate after buffering,
not a sign-off figure.

Verification results, also on this tree:

| check | result | make target |
|---|---|---|
| lint (Verilator `-Wall`, slang) at both sizes | clean | `lint` |
| synthesis lint | no latch, loop, undriven or multiply driven net | `elab` |
| unit and top-level tests | all pass | `test` |
| line and branch coverage of `rtl/` in Verilator | 99.6 % of line points, 99.5 % of branch points, 9 exclusions with reasons | `coverage` |
| mutants (30 deliberate test bugs in copies) | 30 killed | `mutants` |
| Murphi models of the transaction protocol | no error found | `model` |
| commit atomicity and ordering at 16 entries | ordering, progress and atomicity proved by k-induction; command-level content bounded to depth 21; undefined operations miss, proved by k-induction | `formal` |

## Known issues

- Layout (`make pnr`) is not built. The block is about 185,000 cells at 4,096 entries, far past the
  40,000 cells at which layout goes unit by unit, and neither the unit layouts, the equivalence check
  of routed netlists nor the gate-level run from X has been done.
- Hold is not timed by any target. One check by hand at the fast corner on the synthesized netlist
  found two misses (bus inputs into their first flops by 8 ps, punt queue macro write data by
  22 ps), which the router's hold repair is expected to fix but which no run has shown.
- A commit whose boundary is latched one cycle early (in the cycle of the tag flip) gives the same
  boundaries as the correct design in the top-level tests. The update engine's bound checker and its
  unit testbench catch it, the top-level tests do not.
- The Murphi pipeline model runs ten frames a run and checks deadlock, not progress under unbounded
  traffic, so a command that never completes while traffic flows would go unseen. Neither model
  covers the clear sweep, and the pipeline model leaves out BLOCK, refusals and the 256-entry limit.
- The depth bounds of the editor's punt buffer (8 segments) and event queue (8 events) rest on an
  exhaustive model of its steering rules and on simulation, not on a proof on the RTL. Assertions
  guard both.
- The proof that a frame reads what the commands committed before its number is bounded to depth 21,
  which does not reach a lookup of committed content. That part rests on simulation, where the same
  property runs as an assertion in every test. The proofs start from reset and do not cover a reset
  in mid-run or refused pushes.
- No test drives mostly punted short frames (33 to 40 bytes) at the full bus rate, which is where the
  punt path is most loaded.
- When several causes reach the sticky register in one cycle, the tests accept any cause the
  specification's order allows for the frames involved, not only the exact one.
- Most top-level tests run at 4,096 entries. Only the tests ending in `_full` run at 65,536.
- The queueing wait after a jumbo burst (up to 198 cycles) is larger than the plan's estimate of
  about 46 cycles, because the measured burst is four MACs of queued short frames at the full bus
  rate. It is reported, not a target.

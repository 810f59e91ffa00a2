Verification plan
=================

We verify the engine against ``doc/interface.rst`` with one transaction-level reference model in C
(``dv/ref``), written from the specification without the RTL and called over DPI from a
SystemVerilog testbench of classes (``dv/tb``). Scapy crafts the frame sets, and tshark decodes the
output label stacks as a second, independent check of every test that writes its output frames. The
same testbench runs in the simulator for results and in Verilator for coverage.

Testbench
---------

- The bus driver packs frames into beats at a given rate (bus length plus 20 bytes per frame), with
  two starts a beat, frames starting in any segment, idle beats and invalid segments inside frames,
  MAC errors and contract violations on demand. Every beat also goes to the model's contract checker,
  so the model decides which frames are admitted, refused or aborted.
- Monitors rebuild the frames of the main and punt outputs and check the output contract. A ready
  driver holds either output at random or in long stalls.
- The command driver pushes BLOCK, STAGE, COMMIT and ABORT over AXI4-Lite, tells the model each push
  and its response, and reads ``LAST_BOUNDARY`` after each commit. The boundary depends on timing, so
  the device reports it, and the model then decides which content every frame must see from its
  number.
- The scoreboard matches frames by an identifier in their last four bytes and checks every byte, the
  next hop, TTL metadata, error, port and punt cause, and at the end every counter, ``SEQ_NEXT`` and
  ``STICKY`` against the model. A cycle watchdog fails a test that hangs.
- Where a test lets an output stall long enough to lose frames, the scoreboard moves each frame
  missing from an output to the one cause the test allows (``OVERFLOW`` or ``PUNT_OVERFLOW``) and
  then compares every counter exactly.
- ``STICKY`` is compared with the model's exact value whenever it was last cleared, or the block
  reset, with no frame in flight. A clear under traffic, and output stalls that lose frames the model
  cannot see (``random_ready``, the overrate part of ``edit_overrate``), are checked against the set
  of causes the model allows.
- Bound checker modules (``dv/checkers``) carry concurrent assertions on every unit's handshakes,
  FIFOs and invariants, and run in every test. Every two-port RAM instance is checked against a
  shadow array (a read returns the last word written there). The parity banks also assert that no
  write is lost, that a held write reaches its bank in the next cycle while reads keep off that
  bank, and that a read of the held address returns the held word.
- Every test starts the device from a random two-state state drawn from its seed.

Unit testbenches exist only for the ingress parser (``dv/unit/ingress``), the update engine
(``dv/unit/update``), the punt queue (``dv/unit/exception``) and the two-port RAM wrappers
(``dv/unit/common``), each with its own model of its rules. The RAM testbench drives both wrappers
with the same random traffic and compares every read with a plain array. In the ``conflict`` tests
the write meets a busy bank in every cycle, and half the reads take the address written in the cycle
before, which the parity banks answer from their holding register. The ``random`` tests add idle cycles and reads of unwritten words. Each
test runs at three shapes (256 x 40, 1,024 x 8 with two macro rows to a bank, and 64 x 300) and
ends by reading back every word written. The reference model has directed checks
of its own (``dv/ref/test_ref.c``), which ``make test`` builds and runs first.

The punt queue testbench drives ``cal_punt_queue`` at its ports the way the editor's punt segment
buffer does. Valid lanes are packed from lane 0, and frames of 1 to 288 segments start in any lane,
two to a beat, with short and idle beats inside frames, error ends, cut frames and segments outside
frames. The model rebuilds each frame from the input and checks every output segment, its order and
cause, and every end report in its lane, at the latency that the first report sets. While the output
is held from an empty queue, a frame must be kept whenever its ceil(n/4) rows fit beside the rows of
the frames kept before it (``punt_report``, ``punt_held_lane0`` to ``punt_held_lane3``,
``punt_corners``). Under random ready, a dropped frame must not fit even when every earlier frame not
yet out still counts as held (``punt_random1`` to ``punt_random8``). ``punt_full_rate`` fills every
lane with the output ready and allows no drop, and ``punt_reset`` resets in mid-traffic and starts a
frame in the first cycle after reset.

Tests
-----

========================  ======================================================================
group                     tests
========================  ======================================================================
forwarding                ``swap_400g``, ``frame_file_mix``, ``random_ready``, ``edit_mix``,
                          ``edit_corners``, ``edit_jumbo``, ``edit_seven``, ``edit_stall``
exceptions and punt       ``punt_causes``, ``ilm_miss``, ``exc_attribution``, ``exc_mac_error``,
                          ``exc_punt_overflow``, ``exc_punt_stall``, ``exc_sticky_order``,
                          ``exc_punt_load``, ``exc_punt_load_ready``, ``exc_punt_fill``,
                          ``exc_punt_sizes``
input contract            ``contract``, ``exc_contract``, ``seg3_abort``, ``edit_overrate``
transactions              ``commit_traffic``, ``pause_commit``, ``refused_stage``,
                          ``block_after_stage``, ``sweep_commands``, ``txn_*`` (among them
                          ``txn_boundary_exact``, a commit swept cycle by cycle while frames are
                          numbered in every cycle)
random mix                ``mix_random_1`` to ``mix_random_4``, ``mix_random_full``
registers                 ``exc_registers``, ``exc_parse_config``, ``exc_push_full``
reset                     ``reset_traffic``, ``exc_reset``, ``txn_first_after_reset``
full size                 ``sweep_commands_full``, ``commit_traffic_full``,
                          ``txn_sweep_length_full``, ``edit_mix_full``, ``mix_random_full``,
                          ``exc_punt_fill_full``, ``exc_punt_sizes_full``
measurements              ``edit_throughput``, ``edit_latency``, ``edit_burst``,
                          ``txn_update_rate_*``, ``txn_commit_latency``
========================  ======================================================================

``exc_punt_fill`` and ``exc_punt_sizes`` stall the punt port while punted frames of several beats
arrive back to back, and every frame must leave that fits in 128 queue beats at ceil(n/4) beats for
a frame of n segments.

The long measurements run under ``make throughput``, ``make latency``, ``make update-rate`` and
``make commit-latency``, outside ``make test``.

``mix_random`` mixes everything at once against the model: every operation in both TTL and TC modes,
frames of 33 bytes to jumbo starting in any segment at up to the full bus rate, transactions with
BLOCK, STAGE, COMMIT and ABORT including refusals and the 256-entry limit, random ``out_ready`` and
``punt_ready``, MAC errors, contract violations and resets in mid-traffic. Each CI seed runs about
100,000 frames. In epochs with random ``out_ready`` the ports cannot show which frames were refused
at admission, so those epochs send no frame headed for drop, no MAC error and no contract violation,
and touch only fresh ILM entries. ``make random-long`` runs four seeds of about two million frames
each, outside CI.

Cover points
------------

- ``edit_mix`` must hit each of 28 points: SWAP, SWAP_PUSH1, SWAP_PUSH2, POP above the bottom and
  POP of the bottom with an IPv4, IPv6 and other payload nibble, each in uniform and pipe TTL mode
  and in copy and set TC mode.
- ``txn_boundary_sweep`` must see boundaries right before and right after a beat with two starts.
- The cover properties listed in ``dv/coverage/cover_points.txt`` must be reached in the coverage
  run: three descriptors resolving in one cycle, two descriptors a cycle, an admitted frame cut by a
  full data buffer, an abort marker on an invalid segment, a commit, a push to a full command FIFO,
  a transaction of 256 entries, and a stage during a retire or abort pass.

Other checks
------------

CI runs ``make lint test elab`` and then ``make coverage formal mutants`` (``.ci/run``). The model
checks, the long measurements, ``random-long`` and every netlist check below run outside CI.

- ``make coverage`` measures line and branch coverage in Verilator for two blocks, each from its
  own tests, and fails when either is below 90 % of its line points or of its branch points. The
  engine is measured over ``rtl/`` from ``dv/tb/tests.txt`` and the engine's unit test lists. The
  resolver is measured over ``rtl/nhr`` and the engine units it instantiates, from
  ``dv/nhr/tb/tests.txt`` and the five unit test lists in ``dv/nhr/unit``, and a shared unit counts
  in the resolver's figure only through its instances there. Each testbench has one coverage build,
  with a second build for the engine's tests at 65,536 entries and a build of its own for a test
  whose line sets other parameters. The figures are the coverage tool's own summary of the points
  left after the exclusions in ``dv/coverage/exclusions.txt``, each with its reason. An exclusion
  may name a block (``resolver:FILE:LINE``) where a shared unit's arm is tied off in the resolver
  and reached in the engine. An exclusion that matches no point, or whose point is hit, fails the
  target. A point counts once for each instance path and build, and case items count as lines. The
  chained test does not run under coverage. The coverage runs start every variable at zero, because
  with random values the registers behind ``$past`` start random and the reset assertions fire in
  the first cycle, so the figures come from that start only. The simulator's runs under
  ``make test`` start from a random state.
- ``make formal`` runs the SymbiYosys proofs of the engine and of the resolver at 16 entries, with
  reset in any cycle and refused pushes (``dv/formal/README.rst``). For the engine, result order,
  progress, commit atomicity, defined operations, command FIFO order with the refusal rule and the
  committed content of the update engine are full proofs. Command FIFO order, committed content and
  commit atomicity together give the command-level commit rule by an argument written in that
  README, not by one proof, and the direct ``commit`` task is bounded to depth 21. The editor's punt
  buffer and event queue bounds are checked from reset to depth 11, and a cover task of the same
  depth must reach a full punt buffer. The punt queue's placement rules and the ceil(n/4) rows of
  each kept punted frame are full proofs at 8 and at 128 rows. The engine's ``reach`` task runs by
  hand only (``make formal-reach``).
- ``make mutants`` plants each row of ``dv/mutants/mutants.tsv`` and of ``dv/mutants/targeted.tsv``
  (deliberate test bugs) in a copy of the tree and runs its catching test. A row counts as killed
  only when the simulator reports errors or a fatal (an assertion, the scoreboard or the cycle
  watchdog) or the output check fails. A build failure, a run that fails with no error report and a
  wall-clock time-out each fail the target, and the old text must stand at the row's line. The drawn
  table holds 30 rows of the engine's units (ids from M01) and 30 of the resolver's (ids from N01,
  units named ``nhr-<unit>``). The resolver's rows come from its own file lists only, because the
  engine units it shares are already drawn under the engine's units. ``make mutants-draw`` fills
  each half of each block's rows (control and datapath) up to 15, drawing with shuf fed from
  ``dv/mutants/seed.txt``, so a later draw adds rows only where one has left. A unit joins
  ``dv/mutants/enabled.txt`` once its rows are committed, and an enabled unit with no rows fails
  the run. The targeted row T01 latches the commit boundary in the cycle of the tag flip.
  ``txn_boundary_exact`` kills it through the scoreboard (``make mutants MUTANT_IDS=T01``), and
  ``txn_boundary_sweep`` kills it too.
- ``make model`` runs the two Murphi models of the transaction protocol and the resolver's model of
  the drain rule. The transaction models were broken on purpose to show that each check can fail,
  and each counterexample is a test of the update engine's unit testbench (``update_murphi``). All
  but one are also top-level tests: ``txn_ce1`` to ``txn_ce5``, ``txn_ce7``, ``txn_ce8`` and
  ``txn_push_full``, which replays the sixth.

Netlist checks
--------------

These run outside CI, before a release. The engine's come first.

- ``make gate-sim`` runs ``commit_traffic`` on the synthesized netlist at 4,096 entries, from unknown
  values in four states, against the reference model. The bound checkers look into the RTL's
  hierarchy and are left out, while the scoreboard, the monitors, the interface assertions and the
  tshark check all run.
- ``make gate-reset`` starts the same netlist from unknown values and checks that every control
  output (valid, start and end of both outputs, the AXI ready, valid and response outputs, and
  ``irq``) is known in every cycle after reset ends. It then cuts ``irq`` from its driver in a copy of
  the netlist and fails unless the check reports it.
- ``make equiv`` proves the routed netlist equal to the RTL at 4,096 entries, with the macros compared
  at their pins, and ``make equiv-synth`` does the same for the synthesized netlist. Only a verdict of
  equivalence with exit 0 passes.
- ``make pnr`` lays out the whole engine at 4,096 entries and passes only with every net routed, no
  router DRC violation and no negative setup or hold slack at the WC and BC corners.
  ``syn/pnr_report.py`` reads the flow's reports and fails on a missing report or an unparsed line.

The resolver has the same checks at its layout size (4,096 next hops and buckets, 2,048 paths), from
the same recipes.

- ``make gate-sim-nhr`` runs ``random_1`` on the synthesized netlist from unknown values, against the
  reference model. The bound checkers are left out, while the scoreboard, the interface assertions
  and the tshark check of the key lines all run.
- ``make gate-reset-nhr`` runs ``dv/nhr/gate/cal_nhr_reset_tb.sv``, once with idle input fields at 0
  and once at X. After reset ends, every control output must be known in every cycle (``in_ready``,
  the valid, start, end and TTL-valid outputs, the AXI ready, valid and response outputs, and
  ``irq``). The first read must return the reset value of ``ETYPE``, and the sweep bit of
  ``CMD_STATUS`` must clear within 4,160 cycles. The target then cuts ``irq`` in a copy of the
  netlist and fails unless the check reports it.
- ``make equiv-synth-nhr`` and ``make equiv-nhr`` prove the synthesized and the routed netlist equal
  to the RTL. Only exit 0 with a verdict of equivalence passes.
- ``make pnr-nhr`` lays out the whole resolver from ``syn/nhr_config.mk`` and
  ``syn/cal_nhr_top.sdc`` and passes only with every net routed, no router DRC violation and no
  negative slack at WC and BC.
- The checks on the synthesized netlist synthesize again when a source is newer, and ``equiv-nhr``
  fails on a routed netlist older than its sources.

Checks that cannot run
----------------------

Every runner and report reader fails when its input is missing or cannot be read, and none counts
such a case as a pass or a zero. We probed each of them once by hand, on copies of the synthesis,
layout and coverage reports of this tree and on small inputs made for the probe, and saw the
failures below. The probes are not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - script
     - probe
     - outcome
   * - ``dv/run_test.py``
     - list line without a seed, required file missing, command past ``--timeout``, status file
       saying the sources were refused, result file of one word
     - results ``FAIL`` (expected a name and a seed), ``MISSING``, ``TIMEOUT`` and ``BUILD``, and the
       summary gives ``FAIL`` (no result written) with exit 1
   * - ``dv/coverage/coverage.py``
     - data file of a passing test deleted, a point line of a data file cut, exclusion without
       its reason, exclusion that matches no point, cover point that no checker has, coverage tool
       missing
     - exit 1 each, naming the file and line
   * - ``make coverage``
     - Verilator replaced by ``false``
     - the models do not compile without Verilator's DPI header, so no build starts, exit 2
   * - ``dv/mutants/draw.py``
     - seed file missing
     - exit 1
   * - ``dv/mutants/run.py``
     - row whose old text is not at its line, row whose test is in no list, three waivers, an
       enabled unit with no rows
     - ``line gone`` and ``test fails unchanged`` with exit 1, and exit 1 before any run for the
       waivers and for the unit
   * - ``tools/synth_summary.py``
     - ``worst slack`` deleted from ``results.rpt``, ``cells.rpt`` deleted, result note of the log
       changed, clock missed by 5 ps
     - report incomplete with exit 1, and exit 1 under ``--require-met`` for the miss
   * - ``syn/pnr_report.py``
     - corner report deleted, slack line changed, metric deleted from the JSON, line added to the
       unrouted report, one DRC marker deleted, unrouted count changed, route metrics deleted
     - missing report, unparsed line, no number for the metric, unparsed line, 4,563 markers
       against 4,564 counted, count 2 with 1 net listed, missing report; exit 1 each
   * - ``tools/equiv``
     - netlist missing, stages folder missing, a stand-in checker that exits 1, 2 or 124
     - exit 1 before the checker runs, and ``FAIL`` (not equivalent, no answer, stopped) with exit 1
   * - ``dv/formal/formal_summary.py``
     - task with status ``UNKNOWN``, task that never ran
     - 2 of 3 tasks did not pass, exit 1
   * - ``dv/scripts/measure_report.py``
     - log without the line of a requested size, ``lost=x`` in a line, failed run
     - no line for that size, unreadable line, run ``FAIL``; exit 1
   * - ``dv/scripts/tshark_check.py``
     - frame line that is not hex, expected file missing, a label changed in two frames, an output
       frame dropped
     - exit 2 for the first two, and exit 1 with one fault for each frame
   * - ``dv/scripts/gen_frames.py``
     - unknown set name
     - exit 2

The resolver's 30 rows were drawn on this tree by ``make mutants-draw``, which at the same time left
the engine's rows as they were. N19 did not build (its fault gave a signal a second driver), so it
left the table and the next draw added N31 in its place. From an empty table, at the sources where
the engine's first 30 rows were drawn, the draw writes exactly those rows. The frame generator writes the same frame
files as before it was shortened, for every set, and the tshark check gives the same verdicts on the
output of ``frame_file_mix`` and on the probes above.

Next-hop resolver
-----------------

The resolver is verified against ``doc/nhr_interface.rst`` in the same way, with a reference model
of its own in C (``dv/nhr/ref``), written from its specification without the RTL, and a testbench
of classes (``dv/nhr/tb``) that reuses the engine's clock, reset and AXI interfaces.

- The bus driver honours ``in_ready`` and places frames in any segment, two starts a beat, with
  one-segment frames of 29 bytes and more, three frame ends in one beat, MAC errors and contract
  violations. Every beat taken also goes to the model's contract checker.
- The command driver pushes STAGE, COMMIT, ABORT, BUCKET, PATH, DOWN and UP, reads
  ``LAST_BOUNDARY`` after each commit and tells the model, and tells it when ``CMD_STATUS`` shows
  that every pushed command has taken effect. Slot choice by boundary is exact. A plain write and a
  DOWN or UP may be seen or not by frames between its push and that point, as the specification
  allows.
- The event driver drives the four protection lanes. The model accepts the old or the new
  protection state only for frames whose select stage may lie on either side of the event, from the
  window's completion cycle (select at ``w + 18`` at the earliest, and at ``w + 201`` at the latest,
  which the 200-cycle boundary bound implies) and the cycle the start left. In the same way a
  frame's table reads fall between ``w`` and ``w + 200``, whatever ``out_ready`` does.
- The scoreboard matches output frames with input frames in arrival order, checks every byte, the
  destination, adjacency, backup flag, TTL metadata, port and error, and at quiet points every
  counter and ``STICKY`` exactly. A test fails when a frame is still open on the output at its
  end. A cycle watchdog fails a test that hangs, and ``out_ready`` held low counts as no progress
  after 25,000 cycles.
- Tests that write key lines are checked by tshark (``dv/nhr/scripts/tshark_nhr_check.py``), which
  decodes each frame's hash fields and compares them with the key the model built.
- Bound checkers (``dv/nhr/checkers``) carry concurrent assertions on every unit's handshakes,
  FIFOs and invariants, and run in every test. ``planted`` switches off only the checker that
  follows the tables through commands once it plants content no command could write. Every test
  starts the resolver from a random two-state state drawn from its seed.

Unit testbenches exist for the ingress and output, the hash, the lookup with the protection state,
the update engine and the register block (``dv/nhr/unit``). The hash testbench compares every key and
CRC with an independent implementation of the specification's recurrence. The others check against
expectations written from the specification, except the update engine's, whose model was written
alongside the RTL and so is not independent of it. The model's own directed checks
(``dv/nhr/ref/test_nhr_ref.c``) run first under ``make test``.

==========================  ====================================================================
group                       tests
==========================  ====================================================================
forwarding and hash         ``basic``, ``nh_low``, ``frame_file_mix``, ``window``, ``three_ends``,
                            ``hash_edge``, ``corner_sizes``
transactions                ``refusals``, ``limit_abort``, ``limit_order``, ``commit_beat``,
                            ``stage_read``, ``group_change``, ``commit_held``, ``commit_stall``,
                            ``push_full``, ``cmd_level``
plain writes and reuse      ``inplace_light``, ``inplace_traffic``, ``planted`` (out-of-range values
                            written into both replicas through a backdoor of the macro models)
protection                  ``up_behind_retire``, ``event_command``, ``four_events``,
                            ``reset_down``, ``event_latency``, ``flag_clear_event``,
                            ``reset_events``, ``prot_level``
registers and errors        ``irq``, ``config_hash``, ``mac_error``, ``counters``, ``regs_map``,
                            ``regs_slow``, ``counter_window``
contract, limits and reset  ``contract``, ``refuse_empty``, ``refused_tail``, ``abort_held``,
                            ``reset_traffic``, ``first_cycle``, ``ready_400g``, ``limits_fill``,
                            ``sweep_length``, ``sweep_length_wide``
random mix                  ``random_1`` to ``random_4``, ``random_wide`` (65,536 next hops)
engine and resolver         ``chain``, the engine's ``cal_top`` feeding ``cal_nhr_top`` port for
                            port, each checked by its own model
==========================  ====================================================================

``regs_map`` and ``regs_slow`` check every register's reset value and access type, SLVERR on every
unmapped and read-only access, byte strobes and W1C by byte, the second with AXI answers left
waiting for ``rready`` and ``bready``. ``push_full`` fills the command FIFO behind the clear sweep and
checks the refusal, ``ERR_PUSH_FULL``, ``CMD3`` and the poisoned transaction, and ``cmd_level`` holds
every ``CMD_STATUS`` level to the commands pushed since the last zero and to 31. ``commit_stall``
aborts while a 256-entry retire pass runs, under protection events and output stalls of up to 1,500
cycles. ``limits_fill`` holds the output until ``in_ready`` falls and checks the in-flight bounds
between the ports (124 frames and 276 segments), and ``ready_400g`` checks that ``in_ready`` stays
high at 400 Gb/s. ``refused_tail`` and ``abort_held`` cover refused frames that run on past their
start segment, with a bad ``empty`` among their discarded segments, and aborts while the start waits
at a held output, with every counter and ``STICKY`` read exactly after each round. ``counter_window``
holds counter reads to the frames ended more than 10 cycles before the read, and ``prot_level``
holds frames to a DOWN or UP from two cycles after ``CMD_STATUS`` shows it taken. COUNTER_HI latching
and a set of ``ERR_FLAGS`` in the cycle of its clear are not tested, because neither can be seen at the
ports. No test names a refusal at the edge of a ``STICKY`` clear. A bound checker
(``cal_nhr_limits_chk``) asserts the in-flight limits where the design counts them and at the ports in
every test.

The measurements of the resolver's targets run under ``make nhr-throughput``, ``nhr-latency``,
``nhr-update-rate``, ``nhr-commit-latency``, ``nhr-event-latency`` and ``nhr-hash-balance``
(``make nhr-measure`` runs them all), outside CI.

``make model`` also runs the Murphi model of the resolver's drain rule (``dv/model/cal_nhr_drain.m``).
It holds one next hop, two bucket arrays of one bucket each, two paths and two pipes, each with its
own replica, a write queue of two and two frames in flight, and six frames a run. Frames read the NH
entry, the bucket and the path in separate steps, and writes land in any order with those reads.
Three scripts run against it: a make-before-break group change followed by reuse of the old array, an
in-place repair followed by reuse behind an empty commit, and both. It checks that every frame reads
the content its number entitles it to, that the replicas agree once their queues drain, and that no
script step deadlocks. It leaves out the retire pass overlapping the next transaction, aborts,
refusals, the 256-entry limit, the reserved write slot, protection and the clear sweep. Its three
broken variants (the boundary taken at the NH read, an empty commit retiring at once, and a commit
that does not wait for earlier plain writes) each fail with a frame reading content it is not entitled
to, and the design review table names the tests that cover them.

``make formal`` runs the resolver's proofs from ``dv/formal/cal_nhr_formal.sby`` at 16 next hops.
Commit atomicity and order on the shared transaction core, the drain rule, the boundary passing
within 200 cycles whatever ``out_ready`` does, and the protection select two cycles after an event
are full proofs by k-induction. The bound proof assumes that every frame completes its path read
within 198 cycles of being numbered. The pipes give at most 144 by the argument in
``dv/formal/README.rst``, and a bound checker asserts the 144 cycles in every resolver test. Each
property also runs as a concurrent assertion in every resolver test. The ``nhr_reach`` cover task
runs by hand only (``make formal-nhr_reach``).

``make coverage`` measures the resolver as a block of its own (see `Other checks`_), and
``make mutants`` runs its 30 drawn rows. Each row's catching test is the first random test of its
unit's testbench, except N17, whose ingress unit test ran the simulator out of memory before the
testbench was mended to fail on numbers that go back. N17 names the top-level ``basic``, which
kills it through the ingress checker.

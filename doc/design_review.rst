Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it and reported the faults they could show. A second review of the plan added six
cases (R2-1 to R2-6). The table keeps each fault, the fix now in the design and the test or run that
covers it. Test names are those of ``dv/tb/tests.txt`` and of the unit test lists, and ``make``
names a target.

=====  ======================================================  ========  ======================================================  ============================
id     failing case                                            severity  fix                                                     covered by
=====  ======================================================  ========  ======================================================  ============================
DR-1   A frame past an old boundary waits in a key FIFO while  serious   Each frame takes its epoch (the committed tag) when     txn_boundary_sweep,
       the next transaction commits. Compared with the live              its number is bound and carries it. The new slot is     txn_boundary_exact, txn_ce7,
       tag at lookup time, it takes the new slot although it             used only when pend is set and the tag equals the       make formal
       is numbered below the new boundary.                               frame's epoch.
DR-2   A frame starting in segment 3 is held back, and the     serious   The packer accepts a beat only with room for eight      edit_seven
       next beat brings its rest and a 64-byte frame, both               segments, seven plus one for an abort that closes the
       pushing two labels. Seven segments arrive in one cycle            held frame.
       against a packer sized for six.
DR-3   A one-segment frame next to a straddling frame lets     serious   A frame that ends in its start segment is refused as    edit_overrate, contract
       two keys for one pipe complete in a beat, and a burst             CONTRACT. Admission reserves a key FIFO place for the
       above line rate overflows a key FIFO. A lost key                  frame's pipe and refuses with OVERFLOW when none is
       shifts every later frame onto its neighbour's result.             free.
DR-4   After an abort or after reset the open tag could equal  serious   The open tag is the complement of the committed tag     txn_limit_abort,
       the committed tag, so staged entries became visible at            and flips only at commit. Staging waits for the abort   txn_first_after_reset
       once, or a pending entry of an aborted transaction was            pass to land. The 257th stage is refused before any
       taken as staged and then cleared by the abort pass.               write.
DR-5   Nonzero empty without end inside a frame was            serious   The violation aborts the frame with error and           exc_contract, contract
       discarded, so the frame left 32 bytes short with no               CONTRACT, and the checker hunts for the next start,
       error, or the parser read payload as labels.                      counting one event.
DR-6   During a retire pass the next transaction staged with   serious   The base folds when the boundary passes, staging        txn_block_then_stage,
       the unfolded base and wrote the wrong entries, a                  converts with the newest base, and there are two        txn_full_pair
       second BLOCK overwrote a base still in use, and one               transaction logs.
       log was shared by the transaction being retired and
       the one being filled.
DR-7   After a jumbo frame, short frames pushing two labels    serious   The 32-cycle figure applies to a frame that finds the   edit_latency, edit_burst,
       need three output segments for two input ones, so the             output ready and no earlier frame waiting for           make latency
       last of a burst waits about 46 cycles with the output             capacity. The queueing wait is measured and reported
       ready.                                                            separately.
DR-8   With one status view the next transaction's stages      serious   Separate registers for the open transaction and the     txn_status_views
       overwrite the status of a commit before software reads            last commit.
       its boundary.
DR-9   Two punted frames in one input beat shared a punt       minor     Release and rollback work per frame, and a punted       exc_punt_overflow,
       queue beat, so releasing the first exposed the                    frame never starts in a queue beat that holds an        exc_punt_load_ready
       second's start, and rolling back the second rewound               earlier frame.
       over the first.
DR-10  Retire and fold writes did not set live, so a new       minor     Both writes set live.                                   txn_new_label
       label was dropped as ILM_MISS once retired.
DR-11  Reset in mid-traffic left a start without an end on an  minor     Reset cuts output frames and the receiver shares the    exc_reset, reset_traffic
       output, and the rest of a cut input frame flooded the             reset. The checker hunts after reset and counts one
       CONTRACT count.                                                   event.
DR-12  The clear sweep after reset used only write slots and   minor     Lookups miss without a RAM read during the sweep, so    txn_sweep_length,
       took about 131,000 cycles while commands filled the               the sweep takes every cycle.                            sweep_commands
       FIFO.
DR-13  Small transactions add the commit and boundary wait to  minor     The update rate is measured for 256-entry and for       make update-rate
       each slot write and can bring the rate near 10 M/s.               small transactions under full traffic.
DR-14  At 4,096 entries the block is an estimated 60,000 to    minor     The replica registers the address and the read data at  make synth, make pnr
       80,000 cells, and the ILM address fanout and read                 the macro array. The whole block is laid out at 4,096
       selection are timed only by synthesis.                            entries.
DR-15  The base selection and the 20-bit subtraction do not    minor     Index computation is pipelined, and counter events are  make synth
       fit one stage, and counters with several increments a             registered before the adders.
       cycle need their events registered first.
R2-1   A refused STAGE left its transaction open, so a COMMIT  serious   Every refused STAGE poisons the open transaction. A     refused_stage, txn_refusals,
       already queued published half of it.                              push refused because the FIFO is full poisons the       txn_push_full, exc_push_full,
                                                                         transaction open after the FIFO's tail, and later       make formal
                                                                         pushes are refused until software clears the error.
R2-2   Short frames after four jumbo frames overflowed a       serious   Data buffer 256 beats, 512 frames in flight, key FIFOs  edit_burst, make latency
       128-beat data buffer and 16-key FIFOs at 400 Gb/s with            of 32 and result FIFOs of 256, stated in the
       the output ready.                                                 specification.
R2-3   The plan did not say whether frames carry the FCS, so   minor     Frames on every bus exclude the FCS. The receive MAC    no test, a rule of the
       a rewritten frame could leave with a stale one.                   strips it and the egress MAC generates it.              specification
R2-4   A missing end could resolve three frames in one cycle,  serious   Descriptors queue in the ingress and leave at most two  seg3_abort, ingress_seed1
       two of them for the same pipe, and lose a key.                    a cycle in order, one per pipe.
R2-5   A frame pausing after its first segment held its        serious   The number, epoch and base are bound when the           pause_commit
       number without a lookup, so a boundary never passed               descriptor is emitted, not at the start segment.
       and updates stalled.
R2-6   A BLOCK after a STAGE moved the staged entry to         serious   A BLOCK after a STAGE in the same transaction is        block_after_stage,
       another label.                                                    refused and poisons the transaction.                    txn_refusals
=====  ======================================================  ========  ======================================================  ============================

The Murphi models of the transaction protocol (``make model``) were broken on purpose to show that
each of their checks can fail. Every counterexample found that way is a directed test of the update
engine's unit testbench (``update_murphi``), and all but one (a refused push into an empty FIFO,
which the ports cannot produce) are also top-level tests: ``txn_ce1`` to ``txn_ce5``, ``txn_ce7``,
``txn_ce8`` and ``txn_push_full``, which replays the sixth.

Next-hop resolver
-----------------

The resolver's plan was reviewed in the same way before its design work, by a reviewer who had no
part in it and got the requirements, the engine's specification and plan, and the resolver's plan.
Test names are those of ``dv/nhr/tb/tests.txt`` and of the resolver's unit test lists.

=====  ======================================================  ========  ======================================================  ============================
id     failing case                                            severity  fix                                                     covered by
=====  ======================================================  ========  ======================================================  ============================
NR-1   Numbered at its start segment, a frame whose third      serious   A frame is numbered and takes its epoch when its        commit_held,
       segment waits behind a held output keeps a commit's               header window completes (three segments, its end or     nhr_ingress_stall
       boundary from passing, so its retire and every                    its abort). Frames whose windows complete in one beat
       command behind it (repairs and protection commands                share the epoch. No pipe stalls, so the boundary
       included) wait as long as the output is stalled.                  passes within a bound whatever the output does.
NR-2   A link fails again while software's UP for its group    serious   An event flag per group, set by every event. An UP is   up_behind_retire,
       waits in the command FIFO. The event finds the group              refused while the flag is set, and software clears      event_command, four_events,
       down already and changes nothing, and the UP then                 the flags when it starts a hold-down. An event wins     reset_down,
       brings the group up on a dead link. An event and an               over a command in the same cycle. Every group is down   lookup_protection
       UP in one cycle, a reset of the resolver alone and                after reset. Four event lanes. Down bits and flags
       two monitors firing into one lane lose the event too.             are readable, with an interrupt on events.
NR-3   A legal beat ends three frames (a straddling frame, a   serious   Counting, STICKY and the frame end events take three    three_ends, nhr_regs_seed1
       one-segment frame after a pop and a two-segment                   ends a cycle.
       frame), and counters built for two ends a cycle lose
       one or STICKY names a later cause.
NR-4   The engine's refusal of keys below 16 made next hops    serious   No reserved next hops. A STAGE is refused and poisons   nh_low, refusals, planted
       0 to 15 unusable, and a misaligned or oversized group             the transaction for an undefined slot, a misaligned
       or a path index past the table read another group's               base, k above 12, a group past the table or a path
       buckets or a wrapped path and was forwarded.                      index out of range. Out-of-range plain writes are
                                                                         refused with a flag. The pipe drops any out-of-range
                                                                         value it reads with a named cause.
NR-5   A frame reads bucket 3 (path 13), software rewrites     serious   Every commit, empty ones included, reports RETIRED      inplace_light,
       bucket 3 and reuses path 13 for another group, and                only after every frame numbered below its boundary      inplace_traffic,
       the frame reads the new path 13. The drain rule                   has completed its path read in both pipes. An entry     nhr_update_empty_commit,
       covered only arrays that a commit replaces, and an                that an in-place write stopped referencing is reused    make model
       empty commit retired at once.                                     only after a later commit has retired.
NR-6   The memory table left out the update engine's shadow    minor     The shadow is in the memory table and the sweep.        sweep_length, nhr_update_sweep
       of the control words, which the sweep must clear.
NR-7   Equal bucket counts exist only for 2, 4, 8 and 16       minor     Other path counts use k = 12 with bucket counts         make nhr-hash-balance
       paths, so the balance target could not be set up                  differing by at most one, against the same 10 % limit.
       for other group sizes.
NR-8   A contract abort found after the frame's last segment   minor     The output holds the last segment of an open frame      contract,
       had left would leave a frame without an end on the                until the next segment or the abort arrives.            nhr_ingress_contract
       traffic manager's bus.
NR-9   A write to a live path lands in the two replicas some   minor     The specification says so and points software to the    inplace_light,
       cycles apart, so one flow can alternate between the               make-before-break change. The model accepts the old     inplace_traffic
       old and the new path.                                             or the new entry only between the push and the
                                                                         command's completion.
=====  ======================================================  ========  ======================================================  ============================

The Murphi model of the drain rule (``dv/model/cal_nhr_drain.m``, ``make model``) was broken on
purpose in three ways: the boundary taken at the NH read as in the engine, an empty commit retiring
at once, and a commit that does not wait for earlier plain writes. Each variant fails with a frame
reading content its number does not entitle it to. The first two are the in-place repair followed by
reuse behind an empty commit (``inplace_light``, ``inplace_traffic``), and the third is a group change
committed right after its bucket writes (``group_change``).

Two-port storage
----------------

Moving the two-port memories from register-file macros to two banks of single-port SRAM macros
changed the architecture, so the plan of that change was reviewed in the same way by a reviewer who
had no part in it.

=====  ======================================================  ========  ======================================================  ============================
id     failing case                                            severity  fix                                                     covered by
=====  ======================================================  ========  ======================================================  ============================
SR-1   A single-port bank reloads its output on every          serious   The wrappers give read data in the cycle after the      edit_stall, random_ready,
       access, so a user that keeps a FIFO head in the RAM               read only, and the SRAM model leaves it unknown after   exc_punt_stall, mix_random_1,
       output loses it when a write or an idle cycle follows             a write or an idle cycle, so a user that relies on a    basic, random_1, rf_*
       a read while the consumer stalls.                                 held output fails in simulation. Every user takes the
                                                                         word in that cycle, and the tests pass with the model.
SR-2   A FIFO reads the held address's neighbour next, so the  minor     None. The bypass keeps the wrapper correct for any      rf_conflict, rf_conflict_deep,
       bypass never fires in the data buffer, the result                 user, and the wrapper's unit testbench reads the        rf_conflict_wide
       FIFOs or the resolver's data FIFO.                                address written in the cycle before.
SR-3   The holding register's flag has no reset, so a stale    minor     None. The flag reloads in every cycle from the write    rf_random, reset_traffic
       write from power-up can land in the first cycle.                  request, which its user holds low in reset, so it is
                                                                         clear from the second cycle of any reset. A write
                                                                         meeting the held bank waits in turn, and no entry is
                                                                         live before its first write.
SR-4   Each parity bank is 128 words deep (32 in the           minor     Not changed here. The engine's layout routes clean      make synth, make pnr
       resolver) on 256-word macros, so half of every macro              with these macros, and a smaller macro needs another
       is unused.                                                        layout run. Listed in the known issues.
=====  ======================================================  ========  ======================================================  ============================

Resolver RTL at closure
-----------------------

Before the resolver's release its RTL was read through once more against the specification, for
hazards, timing structure, copied logic and style. The tests of the resolver's specification were
also extended from the specification alone, which found one disagreement (RC-2).

=====  ======================================================  ========  ======================================================  ============================
id     failing case                                            severity  fix                                                     covered by
=====  ======================================================  ========  ======================================================  ============================
RC-1   The replicas' write delays were typed as constants      serious   Both delays derive from the pipe's stage counts in the  lookup_random1, random_1
       equal to the pipe's stage counts. A change of stages              package, and the replica checker asserts that a bucket
       would let a frame's read meet a write at the access               or path read never meets a write in one cycle.
       stage, where the write wins, and the frame would take
       the write's entry without any check firing.
RC-2   The specification bounded the frames and beats held     moderate  The specification now says where the 120 frames and     limits_fill
       between the ports to 120 and 64. The design counts                64 beats are counted and gives the bounds between the
       them in front of its output registers, which hold up              ports (124 frames, 276 segments). A bound checker
       to four frames and 20 segments more. No frame is lost.            asserts both in every test.
RC-3   The read progress counter of the resolver's pipes was   minor     One shared unit (``cal_read_progress``) serves the      make formal, commit_traffic,
       a copy of the engine's.                                           pipes of both blocks.                                   random_1
RC-4   The resolver's error-bit constants only happened to     minor     They are defined as the engine's constants.             make lint
       equal the bits that the shared sequencer sets.
RC-5   The decode's refusal flags had no reset.                minor     They are reset.                                         refusals, limit_order
RC-6   The update port keeps a sweep counter that must run     minor     Not changed. The update checker asserts the lockstep    sweep_length,
       in step with the shadow's.                                        in every test, and the atomicity proof holds it as an   sweep_length_wide, make formal
                                                                         invariant.
=====  ======================================================  ========  ======================================================  ============================

Punt queue placement
--------------------

The punt queue's placement and read side were changed after both blocks had been laid out, because
back-to-back punted frames took more queue beats than the specification counts (PQ-1). The change
was then read through by a reviewer with no part in it, who worked the cases below through it cycle
by cycle and ran bounded proofs and random unit runs of the queue.

=====  ======================================================  ========  ======================================================  ============================
id     failing case                                            severity  fix                                                     covered by
=====  ======================================================  ========  ======================================================  ============================
PQ-1   With ``punt_ready`` low, 27 punted frames of 256 bytes  serious   The members of a beat take consecutive lane memories    exc_punt_fill,
       and one of 9,216 bytes arrive back to back (126 queue             from a rotation that carries on from the open frame,    exc_punt_sizes, punt_report,
       beats). The punt buffer packs segments from lane 0, so            and each frame fills its rows four segments at a time   punt_held_lane0 to 3,
       each short frame reached the queue as 3, 4 and 1                  from its first lane, wrapping within the row. The read  punt_random1 to 8, make formal
       segments. A new frame kept its arrival lanes in its               side sends a wrapping row's head, then its wrap lanes
       first row, and the open frame moved to a fresh row                at the start of the next beat. The checker asserts
       when its lanes met the next start, so each frame took             that a frame opens a row only when its current row is
       one row more than ceil(n/4) and the last frame was                full.
       lost as PUNT_OVERFLOW.
PQ-2   A beat of one-segment punted frames needs a third       minor     Not changed. A frame that ends in its start segment is  contract, punt_full_rate
       start in an output beat once its rows wrap, so such a             refused at the input, so punted frames have two
       stream would leave slower than it arrives.                        segments or more and a beat never needs a third start.
PQ-3   The rotation adder sat in front of the data steering    minor     Each segment's lane is registered with its beat, from   make synth
       of every lane memory, which left the exception unit               the next beat's rotation known a cycle ahead.
       6 ps of slack after buffering.
PQ-4   The lane rotation wrote its result through a computed   minor     Each lane reads the position that rotates into it.      make synth, make equiv
       index, and synthesis warned that a bit might be left
       unknown.
=====  ======================================================  ========  ======================================================  ============================

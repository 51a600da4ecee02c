# Kaduna-L2 Formal Proofs

## 1 Design

The proofs run on the `KD_CFG_FORMAL` build (two cores, two slices, L1 of 4
sets by 2 ways with 2 MSHRs, L2 of 4 sets by 2 ways with 4 MSHRs, 4 write-back
entries and a journal of 4 entries). Each proof has a wrapper module in this
folder that instantiates the design, drives its inputs freely under the
assumptions listed in section 4, keeps ghost state and states the properties
with `KD_PROVE`. Under `FORMAL` the macro gives an immediate assertion for
Yosys, and in simulation the same expression is a concurrent assertion.
Sources are read with `read_slang` and the defines `FORMAL` and
`KD_CFG_FORMAL`.

The three slice proofs share one wrapper, `kd_l2slice_fv`, around the whole
`kd_l2slice` (`kd_l2ingress`, `kd_l2tag`, `kd_l2action`, `kd_l2data`,
`kd_l2rspq`, `kd_mshr`, `kd_mshr_list`, `kd_far`, `kd_evict`, `kd_axi`, `kd_journal`,
`kd_epoch`). Their properties sit in
checker modules that take only slice ports, so the same modules are bound
into the slice in simulation (section 7). A define selects the checker of
each proof (`KD_FV_ORDER`, `KD_FV_BOUND`, none for the dirty byte). The
parameter `SCENARIO` of the wrapper narrows the requests to one fixed
sequence (section 4.2), and the define `KD_FV_CONTRACT` adds the checks of
the journal contract (section 4.3).

Flip-flops are split into single bits before the proof (`simplemap`, or
`techmap` for the slice proofs), so that the unused bits of wide payloads drop
out of the model. In the slice proofs only one byte lane carries data, and the
atomic ALU result is cut to a free value (`cutpoint`), because atomics are
excluded and the ALU would otherwise keep every data bit in the model.

## 2 Results

`make formal` runs the proofs of `formal/proofs.list`, at most three at a
time, each under the time limit given there. The limit counts CPU seconds
per process, so a loaded machine does not stop a proof early, and four times
the limit of wall time ends a run that hangs. A proof may be listed once per
task. A proof that fails, errs or reaches either limit fails the target. An
unbounded result holds for every trace from reset. A bounded result holds for
every trace of the stated number of cycles, reset included. The following
table lists the proofs of `make formal`.

| Proof                     | Design                 | Property                                                  | Engine                  | Reach              | Wall | CPU |
|---------------------------|------------------------|-----------------------------------------------------------|-------------------------|--------------------|------|-----|
| `kd_dirty_once`, `bmc`    | `kd_l2slice`           | No dirty byte lost or written twice                        | abc bmc3                | 32 cycles          | 418  | 246 |
| `kd_dirty_once`, `walk`   | `kd_l2slice`           | As above, for the store-then-walk scenario, past its longest trace | abc bmc3, Glucose | 52 cycles        | 419  | 174 |
| `kd_release_bound`, `bmc` | `kd_l2slice`           | A release into an idle slice is answered within 16 cycles  | abc bmc3                | 26 cycles          | 601  | 73  |
| `kd_slice_order`, `bmc`   | `kd_l2slice`           | Same-address order of one source                           | abc bmc3                | 26 cycles          | 310  | 162 |
| `kd_slice_order`, `pair`  | `kd_l2slice`           | As above, for the pair scenario, past its longest trace    | abc bmc3                | 44 cycles          | 232  | 102 |
| `kd_epoch_fresh`, `induct` | `kd_l2tag`, `kd_epoch` | No full S line with E equal to the epoch holds data read before the last acquire | smtbmc yices, induction | unbounded (k = 2) | 136 | 26 |
| `kd_fence_bound`          | `kd_core_group`        | A fence is answered within 3 cycles once ready             | smtbmc yices            | 16 cycles          | 228  | 147 |
| `kd_journal_bound`, `bmc` | `kd_journal`           | Open releases are held, started and acknowledged under the contract | abc bmc3       | 70 cycles          | 12   | 2   |
| `kd_xbar_order`, `bmc`    | `kd_xbar`              | Per-source request order, no loss or duplication           | smtbmc yices            | 10 cycles          | 195  | 59  |
| `kd_l1d_fill`             | `kd_l1d`, `kd_l1_rspbuf` | No fill older than the core's last acquire               | smtbmc yices, induction | unbounded (k = 2)  | 18   | 15  |
| `kd_scope_bound`          | `kd_scope`             | A fence completes within 2 cycles once ready               | abc pdr                 | unbounded          | 4    | 3   |

Times are seconds from `formal/run_formal.sh` on the shared 8-core machine,
which layout and simulation jobs kept loaded to a load average of 17 to 55.
In the first run of the whole list, `kd_dirty_once`, `kd_slice_order` (task
`bmc`) and `kd_fence_bound` reached what were then wall-clock limits after
only 8 to 62 CPU seconds, which is why the limit now counts CPU time. Those
proofs were rerun at a load average of about 20,
and their figures and those of the task `pair` are from the rerun. The task
`walk` was added after that, and both tasks of `kd_dirty_once` were run
again together at a load average of about 15. `kd_l1d_fill` and
`kd_fence_bound` were run again at a load average of about 18 once the L1
request register was added. The proofs took 1,104 CPU seconds together,
against the 1,200 seconds aimed at for `make formal`.

The task `walk` runs bmc3 with the Glucose solver. On the design with the
slice pipeline that never stalls, at a load average of about 20, it took 174
CPU seconds against 312 with the default solver, both to 52 cycles. Glucose
gave no gain on the 32-cycle task `bmc` of `kd_dirty_once` (192 against 190
seconds) or on the task `bmc` of `kd_slice_order` (172 against 172), so
those keep the default.

The following runs are outside `make formal`, because they take longer than
its budget allows. Each is started by hand in this folder with the `sby`
command given. The reach, scenario and pass figures come from runs with the
options of these tasks, made while the tasks were written on the same loaded
machine, and the CPU figure is the time abc reported.

| Run                                   | Command                                          | Result                                   | Wall | CPU |
|---------------------------------------|--------------------------------------------------|------------------------------------------|------|-----|
| `kd_dirty_once`, task `release_reach` | `sby -f kd_dirty_once.sby release_reach`         | `ReleaseWrites_A` first checked at step 47 | 1,355 | 885 |
| `kd_dirty_once`, task `walk_reach`    | `sby -f kd_dirty_once.sby walk_reach`            | `WalkWrites_A` first checked at step 42  | 488  | 158 |
| `kd_dirty_once`, task `release`       | `sby -f kd_dirty_once.sby release`               | passed, 55 cycles, every trace done by step 52 | 1,416 | 1,341 |
| `kd_slice_order`, task `pair_reach`   | `sby -f kd_slice_order.sby pair_reach`           | `LoadSeesStore_A` first checked at step 37 | 780 | 358 |
| `kd_slice_order`, task `pair_miss`    | `sby -f kd_slice_order.sby pair_miss`            | `LoadMissesLater_A` first checked at step 29 | 736 | 128 |
| `kd_release_bound`, task `contract`   | `sby -f kd_release_bound.sby contract`           | `ContractWait_A` fails at step 24        | 1,630 | 1,140 |
| `kd_journal_bound`, task `pass`       | `sby -f kd_journal_bound.sby pass`               | abc pdr stopped at its 1,500 s limit, not proved | 1,500 | - |
| `kd_evict_once`                       | `sby -f kd_evict_once.sby`                       | passed, 15 cycles (earlier run)          | 1,228 | -  |
| `kd_xbar_order`, task `induct`        | `sby -f kd_xbar_order.sby induct`                | passed, unbounded by 2-induction (earlier run) | 228 to 337 | - |

The properties are stated as follows.

1. `kd_dirty_once`: one byte of one line is tracked (lane 37, so the byte sits
   in the upper AXI beat). The store that carries a marker value in that byte
   is the newest store of the byte: earlier stores of the byte carry other
   values and no store of it follows. W bursts are matched to their AW in
   order. The marker reaches memory at most once (`MarkerOnce_A`), no write of
   the byte follows it (`NoWriteAfterNewest_A`), a system release that
   arrives after the marked system-scope store was acknowledged is not
   answered before the marker was written (`ReleaseWrites_A`), and a flush or
   invalidate walk commanded after the acknowledgement does not end before it
   either (`WalkWrites_A`). A store acknowledged with `err` has no effect, so
   it ends the tracking of its byte.
2. `kd_slice_order`: two requests of one source to one line are marked first
   and second at the ingress. The second is answered only after the first
   (`SecondAfterFirst_A`), each is answered once, a load after a store of the
   pair returns the stored byte unless another store of the byte or a refused
   write came between or the store was answered with err (`LoadSeesStore_A`),
   and a load before a store never returns the store's value
   (`LoadMissesLater_A`). The order through `kd_xbar` is proved by
   `kd_xbar_order`, and because the crossbar keeps per-source order to each
   slice, the two proofs together cover the path from the core port to the
   slice.
3. `kd_release_bound`: a system release is answered with `XRSP_FENCE` no later
   than 16 cycles after it enters the slice (`ReleaseBound_A`), and every
   such answer closes an open release or acquire (`AnswerOpen_A`). A bound of
   13 cycles also passed at the same depth, so 16 is not shown to be tight.
4. `kd_l1d_fill`: a request is stale once an acquire (flash clear) has fired
   after its acceptance. A ghost mark follows each request through the request
   queue, the request register, the crossbar slot and the response buffer of
   `kd_l1_rspbuf`. A stale fill is never
   installed (`FillNotStale_A`), and a load hit never reads a line installed
   from a stale fill (`HitNotStale_A`). The remaining assertions are the
   invariants that make the induction close.
5. `kd_epoch_fresh`: a ghost bit per way is set when a fill installs the way
   while the MSHR current bit it reads at P4 is set, and every acquire or
   delayed advance clears all of them in the cycle it passes P3. The MSHR
   clears its bits only at the end of the registered clear pulse in the next
   cycle, so a bit read in the pulse cycle does not set the ghost bit. A valid, full S way whose E equals the slice epoch must have
   its bit set (`FreshIsNew_A`). The tag array is followed through its write
   port. The MSHR view and the write-back state are free inputs. The proof is
   a 2-induction, made inductive by the invariants of section 2.1.
6. `kd_xbar_order`: two requests of one symbolic source to one symbolic slice
   are marked in the two low tag bits. The first leaves the crossbar before the
   second, each leaves once, only at its own slice and only after it was
   accepted.
7. `kd_journal_bound`: under the contract of section 4.3, `OpenHeld_A`,
   `IdleStarts_A` and `AckEachCycle_A` show that an open release is always
   waiting, in the running pass or being acknowledged, that an idle unit
   starts a pass for a waiting release and that an acknowledgement is offered
   in every cycle one is owed. In the task `pass` a ghost counter also
   measures each pass (drain or tag walk) from its start until the unit is
   idle again, and `PassBound_A` states that it never exceeds 256 cycles.
8. `kd_scope_bound` and `kd_fence_bound`: a fence is ready once every earlier
   request of the core has its response and, at system scope, every slice has
   acknowledged each message phase. The fence response of `kd_scope` comes no
   later than 2 cycles after the first ready cycle, and the core response of
   the core group no later than 3 cycles after it.

### 2.1 Invariants of the Epoch Proof

The task `induct` of `kd_epoch_fresh.sby` defines `KD_FV_INDUCT`, which adds
the following assertions to `kd_epoch_fv.sv`. A full S way is a way that is
valid, S and F, and the window of an epoch range runs from its first to its
last value modulo the epoch span. With them, `FreshIsNew_A` holds at every
step once it holds at the two steps before.

| Assertion                | Invariant                                                                                   |
|--------------------------|---------------------------------------------------------------------------------------------|
| `LiveInWindow_A`         | Every full S way has E in the window from the floor to the epoch                           |
| `LiveInPass_A`           | In a running pass, every full S way of a set already scrubbed has E in the window from the pass start to the epoch |
| `NoStampNoFresh_A`       | Without the stamp flag no full S way has E equal to the epoch                              |
| `NewWhenFresh_A`         | Every full S way with E equal to the epoch has its ghost bit set                           |
| `PendingFromShadow_A`    | A full S way of the row waiting in P4, other than a fill's way, is the same line with the same E in the array |
| `PendingScrubbed_A`      | A full S way of a scrubbed row waiting in P4 has E in the window of the pass               |
| `FillStamped_A`          | A fill in P4 that may install a full S line has raised the stamp flag                      |
| `PulseBehindClear_A`     | In the cycle of the clear pulse, P4 holds the acquire or delayed advance that caused it, so no fill is written there |
| `PassInWindow_A`         | The pass start lies in the window from the floor to the epoch and differs from the floor   |
| `IdleNoScrub_A`, `ScrubCount_A`, `IssuedWrapped_A`, `ScrubOrder1_A` to `ScrubOrder4_A` | Scrub ops issued in a pass are done or in P1 to P4, in set order |
| `InitEmpty_A`, `InitZero_A`, `RamShadow_A` | No op is in flight during tag initialization, and the tag array equals the followed copy once a set is initialized |
| `SetsApart_A`, `P4Busy_A`, `SetlessNoWrite_A`, `ScrubBusy_A` | Ops in P1 to P4 work on different sets, and only ops that own a set write one |
| `P2Row_A`, `P3Row_A`, `P3Lookup_A`, `P3Hit_A`, `P3Fresh_A` | The row read for an op equals the array, its hit and victim entries are the row's, and a system access is fresh only on an S line |

The invariants were found from the induction counterexamples and are proved
with the property, so none of them is assumed.

## 3 Reach of the Bounded Proofs

A bounded proof says nothing about a check that its depth cannot reach. Each
slice sby file has tasks `reach`, which restate the covers of its checker as
failing assertions, so that abc bmc3 reports the shortest trace that reaches
each one. The following table gives the shortest traces found and what each
proof depth therefore covers.

| Proof              | Environment          | Event                                              | First step | Found with                       |
|--------------------|----------------------|----------------------------------------------------|------------|----------------------------------|
| `kd_dirty_once`    | free, two requests   | Marker written to memory                           | 30         | two to three requests, prompt memory |
| `kd_dirty_once`    | free, two requests   | Release or walk ends after the marked store's acknowledgement | not reached by step 31 | three requests, prompt memory |
| `kd_dirty_once`    | store, then release  | Release answered after the marked store's acknowledgement (`ReleaseWrites_A` checked) | 47 | task `release_reach` |
| `kd_dirty_once`    | store, then walk     | Walk ends after the marked store's acknowledgement (`WalkWrites_A` checked) | 42 | task `walk_reach` |
| `kd_slice_order`   | free, two requests   | Second of the pair answered                        | 22         | task `reach`                     |
| `kd_slice_order`   | free, two requests   | Load answered after a store of the pair            | not reached by step 27 | two requests, prompt memory |
| `kd_slice_order`   | pair, gap 4          | Second of the pair answered                        | 22         | a run made before the memory, watermark and response assumptions of the scenario were added |
| `kd_slice_order`   | pair, gap 4          | Load answered after a store of the pair (`LoadSeesStore_A` checked) | 37 | task `pair_reach` |
| `kd_slice_order`   | pair, gap 4          | Load before a store of the pair answered (`LoadMissesLater_A` checked) | 29 | task `pair_miss` |
| `kd_release_bound` | free, one request    | Release answered                                   | 21         | six requests, free memory         |
| `kd_release_bound` | free, one request    | Release older than 20 cycles                       | 29         | three requests, prompt memory     |
| `kd_release_bound` | free, one request    | Release older than 26 cycles                       | 35         | two requests, prompt memory       |

The slice needs 5 cycles after reset to initialize its tags, so the first
request enters at step 7, and a store to a line that is not cached is
written to memory only by an eviction, a walk or a release pass. The checks
that need a release or a walk to complete after the tracked store was
acknowledged are not reached within the 32 cycles of the free environment.
The narrow scenarios of section 4.2, which send each request in the first
cycle it may be sent, reach them at step 47 (release) and step 42 (walk). A
scenario task asserts `ScenarioDone_A`, which states that every trace of the
scenario has answered its last request (or ended its walk) by step
`DONE_BY`, and runs to a depth past `DONE_BY`. A passing task therefore
shows that its depth exceeds the longest trace of its scenario, so every
check of the scenario is covered. The following table lists the scenario
tasks and their figures.

| Task                         | Scenario                                  | Checks first reached at  | `DONE_BY` | Depth | In `make formal` |
|------------------------------|-------------------------------------------|--------------------------|-----------|-------|------------------|
| `kd_slice_order`, `pair`    | 3, `PAIR_GAP` 4                           | 22, 29 and 37            | 40        | 44    | yes              |
| `kd_dirty_once`, `release`   | 1                                         | 47                       | 52        | 55    | no, by hand      |
| `kd_dirty_once`, `walk`      | 2                                         | 42                       | 48        | 52    | yes              |

With the free request stream a release pass at the formal size (four
journal entries or a walk of four sets, each way op with its write and
response) is far beyond any affordable depth. `kd_release_bound` therefore
checks a 16-cycle bound for a release into an idle slice only (the release
is the only request, and no walk is commanded), which its 26-cycle depth
reaches for releases that enter at steps 7 to 9. With one more request, a
release that enters at step 7 took 28 cycles: a store that came after it was
journaled before its pass started, so the pass drained the line and waited
for its write response (answer at step 35). A 26-cycle bound fails there.

Every check is clocked, so a run reports an event one step after the cycle in
which it happens, and a bounded run of depth N checks the events of steps 0
to N - 2.

## 4 Environment

### 4.1 Assumptions

The following table lists what each wrapper assumes of the inputs it drives.

| Proof            | Assumption                                                                          |
|------------------|-------------------------------------------------------------------------------------|
| all              | Reset is low in the first cycle only                                                |
| slice proofs     | Requests use the ingress credits, are loads, stores or system releases (no atomics, no system acquires) of either core, and go to three lines of set 1 and one line of set 2. Stores write lane 37, lane 5, both or the whole line |
| slice proofs     | A core has at most one release open. Journal limit and watermark are free and held. At most one flush or invalidate command per trace |
| slice proofs     | Memory takes W beats behind their AW, answers B only for writes it has taken and R (two beats, any interleaving) only for reads it has taken, and returns at a read of the tracked line the value its last answered write left. The response port is free and the far-atomic channel idle |
| `kd_dirty_once`  | Two requests per trace, and memory answers every owed read and write in the next cycle (`PROMPT`), in any order among those owed |
| `kd_slice_order` | Two requests per trace (the marked pair) and prompt memory                          |
| `kd_release_bound` | One request per trace (the release), no flush or invalidate command, prompt memory and a response port that is always ready |
| `kd_l1d_fill`    | Sixteen lines (four per L1 set), request id zero and no fence on the request port   |
| `kd_l1d_fill`    | Fence messages and fence completions idle, since they touch no tag or MSHR state    |
| `kd_l1d_fill`    | The crossbar and slices hold at most 4 requests and answer each once with its own tag, kind, core and slice, within the L1 credits |
| `kd_fence_bound` | Sixteen lines and request id zero, the crossbar and slices as for `kd_l1d_fill` with fence messages answered by `XRSP_FENCE`, and enable held high once raised |
| `kd_scope_bound` | Responses come only for open accesses and messages, and the L1 takes the flash clear and the fence response when nothing is open |
| `kd_xbar_order`  | Requests carry their own core as source, with the payload beyond op, address and tag tied off because the crossbar does not read it. Ingress credits are honoured and the response network is idle |
| `kd_epoch_fresh` | Fill, target and core ops carry their own source and four tags per set, the MSHR view, lock vector, current bits, write-back lookup, write-back credits and response credit returns are free, and a re-issued target works on its own way |
| `kd_journal_bound` | The contract of section 4.3, acknowledgements always taken, write-back credits never above the entry count, and each core has at most one release open |

The request count and the prompt memory of the slice proofs cut the trace
space so that the depth reaches the first write of the tracked byte. With
three requests and free memory timing, abc bmc3 took 305 seconds to reach
step 29 of `kd_dirty_once`, still short of that write.

### 4.2 Narrow Scenarios

A scenario fixes the order and timing of the requests, so that its traces
have a longest one. Each request is sent in the first cycle it may be sent,
the response port is always ready, memory answers OKAY in the next cycle and
the watermark is off. The remaining choices are free: the core, the line and
bytes of each store, the marker and other data, the journal limit (so a
release may fall back to a walk), the op of each request of a pair and the
order in which memory answers. The following table lists the scenarios.

| `SCENARIO` | Requests                                                                                     |
|------------|----------------------------------------------------------------------------------------------|
| 1          | A system store of the tracked byte at the first free credit, then a system release of either core in the first cycle after the store's acknowledgement |
| 2          | A system store of the tracked byte at the first free credit, then a flush or invalidate command in the first cycle after the store's acknowledgement |
| 3          | The first request of the pair at the first free credit and the second 1 to `PAIR_GAP` cycles later (later only while no credit is free), each a load or a store of the tracked line |

### 4.3 Journal Contract

`kd_journal_bound` checks `kd_journal` against a contract for the rest of
the slice, in place of the fixed-latency stand-in used before. The following table lists the contract. The task `contract` of
`kd_release_bound.sby` checks the same figures on the real slice (define
`KD_FV_CONTRACT`, four requests and one walk command, 30 cycles).

| Item      | Contract                                                                                   | Value    |
|-----------|--------------------------------------------------------------------------------------------|----------|
| Wait      | The next op of a pass is taken within this many cycles of being ready, however often the credit check or the pipeline refuses it | 8 cycles |
| Done      | While ops are in flight, one leaves D2 at least this often                                 | 7 cycles |
| Scan      | While scans are owed, one reports at least this often, in the order taken                  | 4 cycles |
| Retire    | A write-back entry retires within this many cycles of its allocation                       | 4 cycles |
| Ack       | An acknowledgement is taken in the cycle it is offered                                     | -        |

The task `bmc` of the journal proof passes with these figures. The pass
bound (`PassBound_A`) is left out of it, because a pass under the contract
runs longer than any affordable depth. In a counterexample to a 96-cycle
bound, a walk pass of four scans and its way ops, each op waiting its full
8 cycles, was still running after 97 cycles. Bounds of 128 and 160 cycles
were neither refuted nor shown by abc bmc3 within several minutes at their
first checked step. The task `pass` states a 256-cycle bound for abc pdr,
which did not close in 1,500 seconds. The release bound that the three
remaining properties compose to (the rest of a running pass, one full pass
and one cycle per core for the acknowledgements) is therefore stated, not
proved.

The task `contract` fails on the real slice at step 24 (`ContractWait_A`).
The second scan op of a walk waited 9 cycles, first behind a core op of its
set, which took the turn that the journal yields after each op, and then
behind a fill of that set, which has priority over maintenance ops. Each
holds the set for 4 cycles in P1 to P4. The wait of a
maintenance op therefore grows with the fills and re-issued targets that the
4 MSHRs can send to one set, and the 8-cycle figure does not hold. The
fixed-latency stand-in used before failed at step 5 for the same reason
(tag initialization refuses the first scan op for 3 cycles).

## 5 Not Proved

* No slice proof is unbounded. abc pdr ran for about 13 minutes on each of
  the three slice tasks (the free environments of `make formal`, with the
  wrapper techmapped as for bmc3) and reached frames 10 to 18 without
  closing, so the runs were stopped. The free environments stay bounded at
  26 to 32 cycles with one or two requests, where release and walk
  completion after a store (`ReleaseWrites_A`, `WalkWrites_A`) and loads
  that miss are not reached. Only the narrow scenarios reach them.
* The store-then-release scenario of `kd_dirty_once` is proved past its
  longest trace only by hand (task `release`, 1,341 CPU seconds), because
  it does not fit the budget of `make formal`. The store-then-walk scenario
  is proved there.
* `kd_release_bound` covers only a release into an idle slice (16 cycles).
  In the store-then-release scenario every release is answered by step 52,
  as the task `release` of `kd_dirty_once` shows by hand. The journal side of the composed release bound is proved bounded, without
  its pass bound, and the contract it rests on fails on the real slice
  (section 4.3). A release bound under general traffic is therefore not
  proved.
* Atomics, system acquires and the far-atomic channel are not driven in the
  slice proofs, and memory answers in the next cycle, so write combining
  against a slow write response and reordered responses of several writes
  are not covered there (`kd_evict_once` covers them for `kd_evict` and
  `kd_axi` to 15 cycles, outside `make formal`).
* `kd_epoch_fresh` holds for `kd_l2tag` and `kd_epoch` with the MSHR and
  write-back state free, which covers any behaviour of those units, but it
  assumes that a re-issued target works on its own way. That rule is checked
  in simulation by `InternalOnOwnWay_A` of `kd_l2tag`.
* Same-address order is not proved for the response network, and the
  composition of the crossbar and slice order proofs is an argument, not a
  proof.

## 6 Planted Faults

`formal/run_faults.sh` applies each fault of `faults.tsv` to a copy of the
sources and reruns its proof, which must fail with a counterexample. An
induction proof is rerun as a bounded check there, because a failed induction
step alone shows no trace. A proof file with a task `bmc` runs that task, so
that the induction invariants are left out and the property itself must
fail. A row may name the task to run. The following table lists the results.

| Fault | Proof            | Change                                                   | Result                               |
|-------|------------------|----------------------------------------------------------|--------------------------------------|
| 1     | `kd_l1d_fill`    | Fill installed without the epoch compare                 | caught by `FillNotStale_A`           |
| 2     | `kd_l1d_fill`    | Flash clear no longer waits for the epoch wrap guard     | caught by `MshrStaleEpoch_A`         |
| 3     | `kd_l1d_fill`    | Flash clear leaves the valid bits set                    | caught by `LineFresh_A`              |
| 4     | `kd_xbar_order`  | Every pop takes the head slot of output 0                | caught by `ReqInOrder_A`             |
| 5     | `kd_evict_once`  | A write-back combines into an entry already sent         | caught by `NewestInMemory_A`         |
| 6     | `kd_evict_once`  | A second write of a line is not held behind the first    | caught by `OneWritePerLine_A`        |
| 7     | `kd_fence_bound` | Release drain condition made an AND, so a release hangs  | caught by `FenceBound_A`             |
| 8     | `kd_scope_bound` | As fault 7                                               | caught by `FenceBound_A`             |
| 9     | `kd_epoch_fresh` | An acquire may advance the epoch onto the floor          | caught by `FreshIsNew_A` (task `bmc`, 20 cycles) |
| 10    | `kd_epoch_fresh` | A fill installs full without its current bit             | caught by `FreshIsNew_A` (task `bmc`, 20 cycles) |
| 11    | `kd_dirty_once`  | `kd_evict` leaves a sent entry eligible to be sent again | caught by `MarkerOnce_A` at step 31  |
| 12    | `kd_release_bound` | `kd_journal` never raises an acknowledgement           | caught by `ReleaseBound_A` at step 25 |
| 13    | `kd_slice_order`, task `pair` | A fill overwrites the dirty bytes with memory data | caught by `LoadSeesStore_A`          |
| 14    | `kd_journal_bound` | `kd_journal` never raises an acknowledgement           | caught by `AckEachCycle_A`           |
| 15    | `kd_journal_bound` | An idle journal starts no pass for a waiting release   | caught by `IdleStarts_A`             |
| 16    | `kd_dirty_once`, task `walk` | The walk busy flag drops when the pass starts | caught by `WalkWrites_A`             |

Faults 1 to 3 are checked at 12 cycles and fault 4 at 10 cycles. Fault 6
puts two writes of one line on AXI. `NewestInMemory_A` alone sees it only
when their B responses also come in reverse order, in a counterexample of 17
cycles, so `OneWritePerLine_A` states the rule itself and catches the fault
within the 15-cycle bound.

The first unbounded run of `kd_epoch_fresh` found a design fault at step 38.
A re-issued system-scope store made a line S that had been filled non-S
before an advance, and kept its F and its old E. A scrub pass that had
visited the set while the line was non-S then let the epoch wrap onto that E.
The target store now clears F when it makes a line S. With that change
planted back in a copy, the 2-induction fails at `PendingFromShadow_A`,
which no longer holds for a full S way that the target store creates. No
bounded run reaches the 38-step trace within the budget, so this fault has
no row in `faults.tsv`.

## 7 Simulation

The checkers of the slice proofs are bound into every `kd_l2slice` of the
slice, bring-up and top-level testbenches by `kd_l2slice_sva.sv`, which holds
the module `kd_l2slice_sva` and the `bind` statements. The ghost freshness of
`kd_epoch_fresh` is bound beside it as `kd_epoch_fresh_sva`. The same `KD_PROVE`
expressions then run as concurrent assertions in Verilator. The following
table lists how the bind module makes the choices that the proofs leave free.

| Checker                | Choice in simulation                                                        |
|------------------------|-----------------------------------------------------------------------------|
| `kd_dirty_once_sva`    | The first store a slice takes picks its line and lowest enabled lane, and is the marked store. A later store or atomic to that byte ends the check, because older values may still be owed to memory |
| `kd_slice_order_sva`   | Pairs are taken one at a time: any load, store or atomic starts a pair once the last one is settled, and the next request of its source to its line is the second. A write refused by memory (BRESP not OKAY) turns off the load-after-store check of the pair |
| `kd_release_bound_sva` | The bound is 4,000 cycles, because testbench memory answers in up to hundreds of cycles. Acquires, which are also answered with `XRSP_FENCE`, are counted apart |
| `kd_epoch_fresh_sva`   | The property of `kd_epoch_fresh` on the whole tag array, with the real MSHR current bit of each fill, masked in the cycle of the clear pulse, in place of the free one of the proof |

The files are listed in `dv/tb/tb.f`, `dv/unit/l2slice_tb/l2slice_tb.f` and
`dv/unit/l2slice/tb_l2slice_bringup.f`.

The first version of the bind was run with the top-level tests of the
formal build `formal_*release*`, `formal_flush_traffic`, `formal_mix`,
`formal_mix_atomic` and `formal_uc4_host_rewrite`, and with the formal-build
tests of the slice and bring-up benches. Three kinds of failure came up, and
each was a checker fault: a load after a write refused by memory reads the
older value, a bench sends several acquires of one core at once, and a
malformed atomic is answered with err ahead of older requests. The checkers
were changed for each, and the two release tests with refused writes then
passed. With the final checkers, 41 of those 44 tests passed, and the three
that failed (`l2slice_release_formal`, `formal_release_bresp`,
`formal_release_bresp_mix`) tripped `kd_epoch_fresh_sva` after an
invalidate command, which clears the current bits without an acquire. The
ghost is now cleared by acquires only, as in the proof. The three tests, the formal-build acquire tests of the bring-up
bench, `formal_uc4_host_rewrite` and `formal_epoch_wrap_lag` then passed
(10 of 10). The other tests of the earlier run were not rerun after that
change, and no test of the full or reduced build has been run with the bind,
which was only linted there.

## 8 Mutant Equivalence

Five mutants of `dv/mutants.tsv` survive every test because they cannot
change any output. `formal/run_equiv.sh` plants each in a copy, from its row
of the table, and proves it equal to the original on the `KD_CFG_FORMAL`
build with a miter of both copies on shared inputs. `make mutants` reruns
these proofs in place of a simulation. The following table lists them.

| Mutant | Unit         | Method                                                                 | Result |
|--------|--------------|------------------------------------------------------------------------|--------|
| `m002` | `kd_l1_rspbuf` | Registers without a reset start at zero in both copies, and every register is merged with its twin by induction. The drain response is compared only while it is valid, because `kd_l1d` takes it only then | proved on `kd_l1d` before the split, not rerun on `kd_l1_rspbuf` |
| `m008` | `kd_scope`   | Reset in the first cycle, outputs equal every cycle, abc pdr           | proved, unbounded |
| `m037` | `kd_epoch`   | Reset in the first cycle, free inputs, abc pdr                         | proved, unbounded |
| `m038` | `kd_epoch`   | Reset in the first cycle, free inputs, abc pdr                         | proved, unbounded |
| `m040` | `kd_journal` | Reset in the first cycle, abc pdr                                      | proved, unbounded |

Each miter was checked against a mutant that a test kills: `m009` in the
`kd_scope` miter, `m003` in the `kd_l1d` miter, `m039` in the `kd_journal`
miter and `m034` in the `kd_epoch` miter. Every one of them fails. The `m002`
proof holds for any equal start of the registers without a reset, which
covers the random start of simulation.

# Kaduna-L2 Formal Proofs

## 1 Design

The proofs run on the `KD_CFG_FORMAL` build (two cores, two slices, L1 of 4
sets by 2 ways with 2 MSHRs, L2 of 4 sets by 2 ways with 4 MSHRs, 4 write-back
entries and a journal of 4 entries), except the task `full` of
`kd_answer_bound`, which runs the full build. Each proof has a wrapper module
in this folder that instantiates the design, drives its inputs freely under
the assumptions listed in section 4, keeps ghost state and states the
properties with `KD_PROVE`. Under `FORMAL` the macro gives an immediate
assertion for Yosys, and in simulation the same expression is a concurrent
assertion. Sources are read with `read_slang` and the defines `FORMAL` and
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
| `kd_dirty_once`, `bmc`    | `kd_l2slice`           | No dirty byte lost or written twice                        | abc bmc3                | 32 cycles          | 55   | 59  |
| `kd_dirty_once`, `walk`   | `kd_l2slice`           | As above, for the store-then-walk scenario, past its longest trace | abc bmc3, Glucose | 53 cycles        | 69   | 74  |
| `kd_dirty_once`, `release` | `kd_l2slice`          | As above, for the store-then-release scenario, past its longest trace | abc bmc3, Glucose | 61 cycles     | 114  | 117 |
| `kd_release_bound`, `bmc` | `kd_l2slice`           | A release into an idle slice is answered within 16 cycles  | abc bmc3                | 26 cycles          | 33   | 36  |
| `kd_release_bound`, `contract` | `kd_l2slice`      | The slice meets the journal contract of section 4.3        | abc bmc3                | 30 cycles          | 108  | 113 |
| `kd_slice_order`, `bmc`   | `kd_l2slice`           | Same-address order of one source                           | abc bmc3                | 26 cycles          | 51   | 56  |
| `kd_slice_order`, `pair`  | `kd_l2slice`           | As above, for the pair scenario, past its longest trace    | abc bmc3                | 44 cycles          | 45   | 51  |
| `kd_epoch_fresh`, `induct` | `kd_l2tag`, `kd_epoch` | No full S line with E equal to the epoch holds data read before the last acquire | smtbmc yices, induction | unbounded (k = 2) | 136 | 26 |
| `kd_fence_bound`          | `kd_core_group`        | A fence is answered within 3 cycles once ready             | smtbmc yices            | 16 cycles          | 228  | 147 |
| `kd_journal_bound`, `bmc` | `kd_journal`          | Open releases are held, started and acknowledged under the contract | abc bmc3       | 70 cycles          | 1    | 1   |
| `kd_journal_bound`, `serve` | `kd_journal`        | As above                                                   | abc pdr                 | unbounded          | 1    | 1   |
| `kd_journal_bound`, `induct` | `kd_journal`       | A pass is idle again within 238 cycles of its start, with its parts (section 3.1) | smtbmc yices, induction | unbounded (k = 20) | 11 | 14 |
| `kd_xbar_order`, `bmc`    | `kd_xbar`              | Per-source request order, no loss or duplication           | smtbmc yices            | 10 cycles          | 20   | 10  |
| `kd_l1d_fill`             | `kd_l1d`, `kd_l1_rspbuf` | No fill older than the core's last acquire               | smtbmc yices, induction | unbounded (k = 2)  | 18   | 15  |
| `kd_scope_bound`          | `kd_scope`             | A fence completes within 2 cycles once ready               | abc pdr                 | unbounded          | 4    | 3   |
| `kd_answer_bound`, `formal` | `kd_l2rspq`          | The release answers of a pass are on `rsp_valid_o` within 5 cycles of its end | abc pdr | unbounded       | 2    | 1   |
| `kd_answer_bound`, `full` | `kd_l2rspq`, full build | As above, for 8 cores within 17 cycles                    | abc pdr                 | unbounded          | 3    | 2   |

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
request register was added. `kd_xbar_order` was run again alone once the
crossbar input buffers kept their payloads in register files, at a load
average of about 14. The tasks of `kd_dirty_once`,
`kd_release_bound` and `kd_journal_bound` were run again, two at a time,
at a load average of about 20 once the urgent maintenance op and the MSHR
choice in P2 were in the RTL, and their figures are from that run. The
tasks `release` of `kd_dirty_once`, `contract` and `serve` were added to
the list then (297 CPU seconds together). With them, and with the 10 CPU
seconds of `kd_xbar_order` on the register-file buffers, the proofs take
about 1,100 CPU seconds together. The other proofs were not rerun on that
RTL. The task `induct` of `kd_journal_bound` was added later and run with
the other two tasks of that proof, one at a time, at a load average of about
10. With it the list comes to about 1,190 CPU seconds, against the 1,200
seconds aimed at for `make formal`, and the whole list has not been run
again outside CI. The tasks of `kd_dirty_once`, `kd_slice_order`,
`kd_release_bound` and `kd_journal_bound` were run again, one at a time, at
a load average of about 8 once `kd_journal` registered its command pulses,
the head of its offer queue and its credit compare, and their figures are
from that run. The task `walk_reach` was run beside them, and its
figures are the clock and process times that sby reported. The ten tasks
also passed, in 534 CPU seconds together, on the registered answer readies
and response credit of `kd_l2rspq` without the journal change. The two
tasks of `kd_answer_bound` were added last and run alone, at a load average
of about 12.

The tasks `walk` and `release` run bmc3 with the Glucose solver. On the
design with the slice pipeline that never stalls, at a load average of
about 20, the task `walk` took 174 CPU seconds against 312 with the default
solver, both to 52 cycles. Glucose gave no gain on the 32-cycle task `bmc`
of `kd_dirty_once` (192 against 190 seconds) or on the task `bmc` of
`kd_slice_order` (172 against 172), so those keep the default.

The task `release` needed 1,341 CPU seconds with the default solver on an
earlier RTL and was run by hand. With Glucose, on the RTL before the
same-set follow, it failed `ScenarioDone_A` at step 54 with `DONE_BY` 52
after 150 CPU seconds, so that RTL no longer ended every trace by step 52.
On the current RTL every trace ends by step 58 (`DONE_BY` 58, depth 61),
and the task runs in `make formal` in 135 CPU seconds. The first step at which
`ReleaseWrites_A` is checked (47) was measured on the earlier RTL and has
not been measured again.

The following runs are outside `make formal`, because they take longer than
its budget allows. Each is started by hand in this folder with the `sby`
command given. The reach, scenario and pass figures come from runs with the
options of these tasks, made while the tasks were written on the same loaded
machine, and the CPU figure is the time abc reported.

| Run                                   | Command                                          | Result                                   | Wall | CPU |
|---------------------------------------|--------------------------------------------------|------------------------------------------|------|-----|
| `kd_dirty_once`, task `release_reach` | `sby -f kd_dirty_once.sby release_reach`         | `ReleaseWrites_A` first checked at step 47 | 1,355 | 885 |
| `kd_dirty_once`, task `walk_reach`    | `sby -f kd_dirty_once.sby walk_reach`            | `WalkWrites_A` first checked at step 48  | 128  | 134 |
| `kd_slice_order`, task `pair_reach`   | `sby -f kd_slice_order.sby pair_reach`           | `LoadSeesStore_A` first checked at step 37 | 780 | 358 |
| `kd_slice_order`, task `pair_miss`    | `sby -f kd_slice_order.sby pair_miss`            | `LoadMissesLater_A` first checked at step 29 | 736 | 128 |
| `kd_evict_once`                       | `sby -f kd_evict_once.sby`                       | passed, 15 cycles (earlier run)          | 1,228 | -  |
| `kd_xbar_order`, task `induct`        | `sby -f kd_xbar_order.sby induct`                | passed, unbounded by 2-induction         | 28   | 19  |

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
   The task `contract` checks the journal contract of section 4.3 on the
   slice instead.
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
   accepted. The proof runs on the behavioral `kd_ram_1r1w`, and the
   invariants of the task `induct` read the rows and the read register of
   each input buffer's register file.
7. `kd_journal_bound`: under the contract of section 4.3, `OpenHeld_A`,
   `IdleStarts_A` and `AckEachCycle_A` show that an open release is always
   waiting, in the running pass or being acknowledged, that an idle unit
   starts a pass for a waiting release and that an acknowledgement is offered
   in every cycle one is owed. The task `induct` proves the pass bound
   (`PassBound_A`) and its parts (`IssueCount_A`, `IssueGap_A`,
   `TailHeld_A`, `TailBound_A`), which section 3.1 describes.
8. `kd_scope_bound` and `kd_fence_bound`: a fence is ready once every earlier
   request of the core has its response and, at system scope, every slice has
   acknowledged each message phase. The fence response of `kd_scope` comes no
   later than 2 cycles after the first ready cycle, and the core response of
   the core group no later than 3 cycles after it.
9. `kd_answer_bound`: the answer of a release is owed from the cycle after
   the end of its pass and is on `rsp_valid_o` no later than 2 `CORES` + 1
   cycles after that end (`AnswerBound_A`), as the Answer term of the
   release bound in the Kaduna-L2 Specification, section 5.7.1, states.
   `kd_l2rspq` passes the fields of an answer through unread, so the
   wrapper marks the watched answer in its tag and only counts the others.
   The offer of one owed answer in every cycle is what `AckEachCycle_A` of
   `kd_journal_bound` shows for `kd_journal`. The same tasks with a bound
   of 2 `CORES` fail at steps 6 (formal build) and 18 (full build), so the
   bound is tight.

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

### 2.2 Invariants of the Journal Pass Bound

The task `induct` of `kd_journal_bound.sby` sets `CHECK_STATE`, which adds
the following assertions to `kd_journal_fv.sv`. They hold in every state
reached from reset and are proved with the pass bound by 20-induction, so
none of them is assumed. An op is owed by a pass when it has not been taken
yet but will be: a drain entry not yet read, a set not yet scanned (its scan
and up to `L2_WAYS` way ops), a scan in flight (its way ops) and each way of
a reported set not yet offered.

| Assertion               | Invariant                                                                                   |
|-------------------------|---------------------------------------------------------------------------------------------|
| `StateLegal_A`          | The pass state is one of its three values and the pass mode is drain, flush or invalidate    |
| `OpsOrder_A`            | The second entry of the op queue is full only behind a full head register                   |
| `OfferPtrs_A`, `ResultPtrs_A` | The write pointer of the offer and result queues is the read pointer plus the count   |
| `OfferRoom_A`, `ScanRoom_A` | Entries read and in the offer queue fit its 3 places, and scans in flight and reported sets fit the 4 places of the result queue |
| `JournalCount_A`, `ScanNext_A` | The journal holds at most 4 entries, and the next set to scan is at most 4        |
| `Inflight_A`            | The in-flight count equals the ops queued for the pipeline plus the ops taken that have not left D2 |
| `ScansOut_A`            | The count of scans out equals the scans queued plus the scans taken that have not reported   |
| `ResultWays_A`          | Every reported set in the result queue has a way left to offer, and no way is marked taken while the queue is empty |
| `WaitRange_A`           | An op waits at the head for at most 11 cycles, and the wait count is zero with no op at the head |
| `QuietOutsideOps_A`, `DrainQuiet_A`, `WalkQuiet_A` | Outside the op phase every queue and the pipeline are empty, and a drain has no scans or reported sets while a walk has no journal reads |
| `DrainOps_A`, `WalkOps_A` | The ops taken, queued and owed by the pass are at most 4 for a drain and 12 for a walk      |
| `PendingBusy_A`         | The write-back snapshot is empty outside the write phase and holds only busy entries          |
| `AgeInOps_A`, `AgeInTail_A`, `AgeAtIdle_A` | The age of the pass is at most `GAP_MAX` times the ops taken, plus the open gap, or plus `GAP_MAX` and the tail age once no op is left |

## 3 Reach of the Bounded Proofs

A bounded proof says nothing about a check that its depth cannot reach. Each
slice sby file has tasks `reach`, which restate the covers of its checker as
failing assertions, so that abc bmc3 reports the shortest trace that reaches
each one. The following table gives the shortest traces found and what each
proof depth therefore covers.

| Proof              | Environment          | Event                                              | First step | Found with                       |
|--------------------|----------------------|----------------------------------------------------|------------|----------------------------------|
| `kd_dirty_once`    | free, two requests   | Marker written to memory                           | not reached by step 31 | task `reach` at depth 33 |
| `kd_dirty_once`    | free, two requests   | Release or walk ends after the marked store's acknowledgement | not reached by step 31 | three requests, prompt memory |
| `kd_dirty_once`    | store, then release  | Release answered after the marked store's acknowledgement (`ReleaseWrites_A` checked) | 47 | task `release_reach` |
| `kd_dirty_once`    | store, then walk     | Walk ends after the marked store's acknowledgement (`WalkWrites_A` checked) | 48 | task `walk_reach` |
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
acknowledged are not reached within the 32 cycles of the free environment,
and neither is a write of the tracked byte.
The narrow scenarios of section 4.2, which send each request in the first
cycle it may be sent, reach them at step 47 (release) and step 48 (walk). A
scenario task asserts `ScenarioDone_A`, which states that every trace of the
scenario has answered its last request (or ended its walk) by step
`DONE_BY`, and runs to a depth past `DONE_BY`. A passing task therefore
shows that its depth exceeds the longest trace of its scenario, so every
check of the scenario is covered. The following table lists the scenario
tasks and their figures.

| Task                         | Scenario                                  | Checks first reached at  | `DONE_BY` | Depth | In `make formal` |
|------------------------------|-------------------------------------------|--------------------------|-----------|-------|------------------|
| `kd_slice_order`, `pair`    | 3, `PAIR_GAP` 4                           | 22, 29 and 37            | 40        | 44    | yes              |
| `kd_dirty_once`, `release`   | 1                                         | 47                       | 58        | 61    | yes              |
| `kd_dirty_once`, `walk`      | 2                                         | 48                       | 49        | 53    | yes              |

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

### 3.1 Release Bound Under Traffic

The bound of a release under free requests is meant to be composed from two
proofs, because no affordable depth reaches a whole pass. The task
`contract` of `kd_release_bound` shows that the real slice meets the
contract of section 4.3, and `kd_journal_bound` shows what `kd_journal`
does under that contract. The argument runs as follows, from the cycle in
which the release reaches `kd_journal` at D2.

1. If a pass is running, it ends within the pass bound P.
2. `IdleStarts_A` starts a pass in the first idle cycle while a release
   waits, and `OpenHeld_A` shows that the release is served by that pass.
3. That pass ends within P, and the release is then owed an
   acknowledgement. `AckEachCycle_A` offers one in every cycle one is owed,
   so with the Ack item of the contract each of the two cores is answered
   within 2 cycles, 4 cycles for both.
4. `ContractAnswer_A` puts the acknowledgement on `rsp_valid_o` in the
   next cycle, or in the cycle after when the queue side of `kd_l2rspq` had
   the output register in the cycle the acknowledgement was taken.

With P counted from the cycle in which a pass starts to its first idle
cycle, the release is therefore answered within 2 P + 7 cycles of reaching
`kd_journal`. The task `induct` proves the pass bound P of steps 1 and 3,
the task `serve` proves steps 2 and 3 unbounded (abc pdr), and the task
`contract` checks the contract on the slice to 30 cycles. The
same task with a wait of 8 cycles in place of 11 fails at step 26, where an
op at the head waits 9 cycles and becomes urgent, so the depth reaches the
urgent path. An op that reaches the head after step 17 is not checked to
its full wait. With `ContractAnswer_A` held to the next cycle, the task fails
at step 22, where an acknowledgement waits in the answer register of
`kd_l2rspq` for the turn of the queue side, so the depth reaches that case
too.

The pass bound is proved by the task `induct` of `kd_journal_bound`, a
20-induction with the invariants of section 2.2 at the formal size (journal
of 4 entries, 4 sets of 2 ways, 4 write-back entries, 2 cores). It takes
about 90 CPU seconds in `make formal`. The following table lists the parts
and the bound. A gap is counted in the cycles of the op phase after the start
or the last op taken while an op is still owed, and the tail in the cycles
from the point where no op is owed to the end of the write phase.

| Assertion      | Part                                                         | Bound                 | Longest found |
|----------------|--------------------------------------------------------------|-----------------------|---------------|
| `IssueCount_A` | Ops taken in one pass (N)                                    | 4 (drain), 12 (walk)  | -             |
| `IssueGap_A`   | Cycles without an op taken while ops are owed                 | 16 (`GAP_MAX` - 1)    | 16, at step 25 |
| `TailHeld_A`   | No op is owed again once none is owed                         | -                     | -             |
| `TailBound_A`  | Cycles of the tail                                            | 15 (`TAIL_MAX` - 1)   | 14, at step 22 |
| `PassBound_A`  | Age of the pass in its first idle cycle                       | 237 (`PASS_MAX`)      | over 30, at step 35 |

The bound is composed inside the proof by `AgeInOps_A`, `AgeInTail_A` and
`AgeAtIdle_A`. Each op taken adds at most `GAP_MAX` = 17 cycles, the gap
before the tail at most 17 more and the tail at most `TAIL_MAX` = 16, so
the age is at most 12 x 17 + 17 + 16 = 237 cycles for a walk and 101 for a
drain. The age counts from the first cycle after the start, so P = 238
cycles from the cycle in which a pass starts to its first idle cycle, and a
release is answered within 2 P + 7 = 483 cycles of reaching `kd_journal`.

The longest cases were found by bounded runs of the same wrapper with a
smaller bound (`GAP_MAX` 16, `TAIL_MAX` 14 and `PASS_MAX` 30), which failed
at the steps given. The gap of 16 cycles is therefore tight, and the tail
may be one cycle shorter than proved. In the trace of the longest gap a
walk takes its four scans back to back, the first three report no ways and
the last reports its ways 4 cycles after its take. The way op reaches the
head of the offer queue 2 cycles later and is taken after its full wait of
11 cycles, 16 cycles after the scan, which is the M + 5 = 16 cycles per op
of the Kaduna-L2 Specification, section 5.7.1. The specification formula
also counts credit waits and slow memory, which the contract excludes, so
its figure and the proved bound are not comparable. The induction did not close with `TAIL_MAX` of 14 or 15 at depth 20, nor with
`GAP_MAX` of 14 at depth 24.

The bound holds only under the contract of section 4.3, which the task
`contract` of `kd_release_bound` checks on the slice to 30 cycles and not
unbounded. The wait of the release at the ingress and P0 before D2 is not
part of either proof. In the environment of the task `contract` it is bounded only
by its depth, and a bound of 16 cycles failed at step 28 there. The
Kaduna-L2 Specification, section 5.7.1, states that part (4,521 cycles at
the formal size with 80 cycles of memory latency) and the whole release
bound (17,134 cycles), and neither figure is proved.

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
| `kd_release_bound`, `contract` | Four requests and one flush or invalidate command per trace, prompt memory and a response port that is always ready |
| `kd_l1d_fill`    | Sixteen lines (four per L1 set), request id zero and no fence on the request port   |
| `kd_l1d_fill`    | Fence messages and fence completions idle, since they touch no tag or MSHR state    |
| `kd_l1d_fill`    | The crossbar and slices hold at most 4 requests and answer each once with its own tag, kind, core and slice, within the L1 credits |
| `kd_fence_bound` | Sixteen lines and request id zero, the crossbar and slices as for `kd_l1d_fill` with fence messages answered by `XRSP_FENCE`, and enable held high once raised |
| `kd_scope_bound` | Responses come only for open accesses and messages, and the L1 takes the flash clear and the fence response when nothing is open |
| `kd_xbar_order`  | Requests carry their own core as source, with the payload beyond op, address and tag tied off because the crossbar does not read it. Ingress credits are honoured and the response network is idle |
| `kd_epoch_fresh` | Fill, target and core ops carry their own source and four tags per set, the MSHR view, lock vector, current bits, write-back lookup, write-back credits and response credit returns are free, and a re-issued target works on its own way |
| `kd_journal_bound` | The contract of section 4.3, write-back credits never above the entry count, no write-back hold, and each core has at most one release open. Scan ways, appends, commands and credits are free |
| `kd_answer_bound` | One pass ends in a trace. One owed answer is offered in every cycle, in any order. Other answers may be owed at any time while at most `CORES` - 1 other cores have one owed, in the answer register or on the output, counting after the pass end those already answered. Data-stage responses are free within the room of the queue, the response port is always ready and no acquire is answered |

The request count and the prompt memory of the slice proofs cut the trace
space, but the free environment of `kd_dirty_once` still writes no tracked
byte within its depth (section 3). With three requests and free memory
timing, abc bmc3 took 305 seconds to reach step 29 of `kd_dirty_once`,
still short of that write.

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
the slice, and the task `contract` of `kd_release_bound.sby` checks the same
figures on the real slice (define `KD_FV_CONTRACT`, four requests and one
walk command, prompt memory, 30 cycles). The following table lists the
contract. An op is at the head when it is first in the two-entry offer queue
of `kd_journal`, and its wait ends when P0 takes it.

| Item   | Contract                                                                       | Value | Checked on the slice  |
|--------|--------------------------------------------------------------------------------|-------|-----------------------|
| Wait   | An op at the head is taken within this many cycles, with or without a credit   | 11    | `ContractWait_A`      |
| Scan   | A scan op reports its set and ways exactly this many cycles after P0 takes it  | 4     | `ContractScan_A`, `ContractScanSet_A` |
| Done   | An op leaves D2 exactly this many cycles after P0 takes it                     | 7     | `ContractDone_A`      |
| Retire | A write-back entry retires within this many cycles of its allocation           | 8     | `ContractRetire_A`    |
| Ack    | An acknowledgement offered is taken in that cycle or the next                  | 1     | `ContractAck_A`       |
| Answer | An acknowledgement taken is on `rsp_valid_o` within this many cycles           | 2     | `ContractAnswer_A`    |
| Arrive | A release reaches `kd_journal` within this many cycles of the ingress          | 16    | `ContractArrive_A`    |
| Credit | The write-back credits less the marked ops in P1 to P3 fall by at most this many per cycle | 1 | `ContractCredits_A` |

The wait of 11 cycles is `MAINT_WAIT` plus `URGENT_WAIT` of the Kaduna-L2
Specification, section 5.2.4, for an op that has its write-back credit.
With prompt memory a credit comes back within that time, so the proof
states the wait without a credit condition. With slow memory a way op may
wait longer for its credit, and the simulation checker of section 7 counts
only the cycles in which the op has one. Scans and completions have a fixed
latency because the pipeline never stalls. The credit item is not used by
`kd_journal_bound`, whose environment gives credits freely, but the
registered credit compare of `kd_journal` relies on it to keep a way op from
reaching P3 without a credit. In simulation the assertion
`CreditStillFree_A` of `kd_journal` checks that outcome directly. The
contract holds only with no
system acquire parked, because the write-back hold of a parked acquire stops
maintenance ops for as long as the scrubber needs.

The earlier form of the contract (a gap of at most 8 cycles between takes,
a completion at least every 7 cycles and a scan at least every 4) failed on
the slice before the maintenance wait was bounded, at step 24, where a walk
scan op waited 9 cycles behind a core op and then a fill of its set. With
the urgent maintenance op the wait is bounded, and the old free gaps were
replaced by the fixed latencies above, which also let the environment of
`kd_journal_bound` report a completion only for an op that P0 has taken.

## 5 Not Proved

* No slice proof is unbounded. abc pdr ran for about 13 minutes on each of
  the three slice tasks (the free environments of `make formal`, with the
  wrapper techmapped as for bmc3) and reached frames 10 to 18 without
  closing, so the runs were stopped. The free environments stay bounded at
  26 to 32 cycles with one or two requests, where release and walk
  completion after a store (`ReleaseWrites_A`, `WalkWrites_A`) and loads
  that miss are not reached. Only the narrow scenarios reach them. The
  free requests of `kd_dirty_once` write no tracked byte by step 31
  either, so `MarkerOnce_A` and `NoWriteAfterNewest_A` are checked only by
  the tasks `walk` and `release`.
* `kd_release_bound` proves a bound only for a release into an idle slice
  (16 cycles). Section 3.1 gives the composed bound under traffic. Its
  journal side is proved except the pass bound, whose parts abc pdr did not
  close, and its slice side, the contract, is checked to 30 cycles only. The
  wait of a release before it reaches `kd_journal` is not proved at all. A
  release bound under general traffic is therefore not proved.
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
| 5     | `kd_evict_once`  | A write-back combines into an entry already sent         | caught by `MarkerFromStore_A`        |
| 6     | `kd_evict_once`  | A second write of a line is not held behind the first    | caught by `OneWritePerLine_A`        |
| 7     | `kd_fence_bound` | Release drain condition made an AND, so a release hangs  | caught by `FenceBound_A`             |
| 8     | `kd_scope_bound` | As fault 7                                               | caught by `FenceBound_A`             |
| 9     | `kd_epoch_fresh` | An acquire may advance the epoch onto the floor          | caught by `FreshIsNew_A` (task `bmc`, 20 cycles) |
| 10    | `kd_epoch_fresh` | A fill installs full without its current bit             | caught by `FreshIsNew_A` (task `bmc`, 20 cycles) |
| 11    | `kd_dirty_once`, task `walk` | `kd_evict` leaves a sent entry eligible to be sent again | caught by `MarkerOnce_A` and `NoWriteAfterNewest_A` at step 46 |
| 12    | `kd_release_bound` | `kd_journal` never raises an acknowledgement           | caught by `ReleaseBound_A` at step 25 |
| 13    | `kd_slice_order`, task `pair` | A fill overwrites the dirty bytes with memory data | caught by `LoadSeesStore_A`          |
| 14    | `kd_journal_bound` | `kd_journal` never raises an acknowledgement           | caught by `AckEachCycle_A`           |
| 15    | `kd_journal_bound` | An idle journal starts no pass for a waiting release   | caught by `IdleStarts_A`             |
| 16    | `kd_dirty_once`, task `walk` | The walk busy flag drops when the pass starts | caught by `WalkWrites_A`             |
| 17    | `kd_journal_bound`, task `pass_bmc` | A pass ends only when every write-back entry is free, not only those of its snapshot | caught by `TailBound_A` at step 20 |
| 18    | `kd_answer_bound` | An answer waits until the queue side is empty            | caught by `AnswerBound_A` at step 7  |

Faults 1 to 3 are checked at 12 cycles and fault 4 at 10 cycles. Fault 17 is
checked by the task `pass_bmc`, the 24-cycle base case of the task `induct`,
because a failed induction step gives no counterexample. Fault 11 is checked
by the task `walk`, because the task `bmc` writes no tracked byte to memory
within its depth. The task `release` also catches it, at step 49. Fault 6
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
`kd_epoch_fresh` is bound beside it as `kd_epoch_fresh_sva`, and the journal
contract as `kd_maint_wait_sva`. The same `KD_PROVE`
expressions then run as concurrent assertions in Verilator. The following
table lists how the bind module makes the choices that the proofs leave free.

| Checker                | Choice in simulation                                                        |
|------------------------|-----------------------------------------------------------------------------|
| `kd_dirty_once_sva`    | The first store a slice takes picks its line and lowest enabled lane, and is the marked store. A later store or atomic to that byte ends the check, because older values may still be owed to memory |
| `kd_slice_order_sva`   | Pairs are taken one at a time: any load, store or atomic starts a pair once the last one is settled, and the next request of its source to its line is the second. A write refused by memory (BRESP not OKAY) turns off the load-after-store check of the pair |
| `kd_release_bound_sva` | The bound is 4,000 cycles, because testbench memory answers in up to hundreds of cycles. Acquires, which are also answered with `XRSP_FENCE`, are counted apart |
| `kd_epoch_fresh_sva`   | The property of `kd_epoch_fresh` on the whole tag array, with the real MSHR current bit of each fill, masked in the cycle of the clear pulse, in place of the free one of the proof |
| `kd_maint_wait_sva`    | The contract of section 4.3 on every slice: an op at the head of the offer queue is taken within 11 cycles in which it has its write-back credit and no write-back hold (`MaintWait_A`), and scans and completions come 4 and 7 cycles after the take (`ScanLat_A`, `ScanSet_A`, `MaintDoneLat_A`) |

The files are listed in `dv/tb/tb.f`, `dv/unit/l2slice_tb/l2slice_tb.f` and
`dv/unit/l2slice/tb_l2slice_bringup.f`.

With `kd_maint_wait_sva` bound, the formal-build slice tests
`l2slice_random_formal`, `l2slice_release_formal`,
`l2slice_overflow_formal`, `l2slice_wb_credit_starve_formal`,
`l2slice_urgent_walk_formal`, `l2slice_release_behind_fills_formal` and
`l2slice_follow_sweep_formal` passed (7 of 7) on the current RTL. No other
test has been run with it, and no planted fault has shown that it fails in
simulation.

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

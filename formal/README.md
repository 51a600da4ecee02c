# Kaduna-L2 Formal Proofs

## 1 Design

The proofs run on the `KD_CFG_FORMAL` build (two cores, two slices, L1 of 4
sets by 2 ways with 2 MSHRs, L2 of 4 sets by 2 ways with 4 MSHRs, 4 write-back
entries and a journal of 4 entries). Each proof has a wrapper module in this
folder that instantiates the design, drives its inputs freely under the
assumptions listed in section 3, keeps ghost state and states the properties
with `KD_PROVE`. Under `FORMAL` the macro gives an immediate assertion for
Yosys, and in simulation the same expression is a concurrent assertion.
Sources are read with `read_slang` and the defines `FORMAL` and
`KD_CFG_FORMAL`.

The three slice proofs share one wrapper, `kd_l2slice_fv`, around the whole
`kd_l2slice` (ingress, `kd_l2tag`, `kd_l2action`, `kd_l2data`, `kd_mshr`,
`kd_evict`, `kd_axi`, `kd_journal`, `kd_epoch`). Their properties sit in
checker modules that take only slice ports, so the same modules are bound
into the slice in simulation (section 7). A define selects the checker of
each proof (`KD_FV_ORDER`, `KD_FV_BOUND`, none for the dirty byte).

Flip-flops are split into single bits before the proof (`simplemap`, or
`techmap` for the slice proofs), so that the unused bits of wide payloads drop
out of the model. In the slice proofs only one byte lane carries data, and the
atomic ALU result is cut to a free value (`cutpoint`), because atomics are
excluded and the ALU would otherwise keep every data bit in the model.

## 2 Results

`make formal` runs the proofs of `formal/proofs.list`, at most three at a
time, each under the time limit given there. A proof that fails, errs or
reaches its limit fails the target. The following table lists the proofs. An
unbounded result holds for every trace from reset. A bounded result holds for
every trace of the stated number of cycles, reset included.

| Proof              | Design                | Property                                               | Engine            | Reach             | Wall | CPU |
|--------------------|-----------------------|--------------------------------------------------------|-------------------|-------------------|------|-----|
| `kd_dirty_once`    | `kd_l2slice`          | No dirty byte lost or written twice                     | abc bmc3          | 32 cycles         | 257  | 209 |
| `kd_release_bound` | `kd_l2slice`          | A release into an idle slice is answered within 16 cycles | abc bmc3        | 26 cycles         | 83   | 57  |
| `kd_slice_order`   | `kd_l2slice`          | Same-address order of one source                        | abc bmc3          | 26 cycles         | 148  | 123 |
| `kd_epoch_fresh`   | `kd_l2tag`, `kd_epoch` | No full S line with E equal to the epoch holds data read before the last acquire | smtbmc yices | 20 cycles | 46   | 45  |
| `kd_fence_bound`   | `kd_core_group`       | A fence is answered within 3 cycles once ready          | smtbmc yices      | 16 cycles         | 116  | 102 |
| `kd_journal_bound` | `kd_journal`          | A release pass ends within 64 cycles of its start       | abc bmc3          | 70 cycles         | 94   | 80  |
| `kd_xbar_order`    | `kd_xbar`             | Per-source request order, no loss or duplication        | smtbmc yices      | 10 cycles         | 54   | 45  |
| `kd_l1d_fill`      | `kd_l1d`              | No fill older than the core's last acquire              | smtbmc yices, induction | unbounded (k = 2) | 29   | 26  |
| `kd_scope_bound`   | `kd_scope`            | A fence completes within 2 cycles once ready            | abc pdr           | unbounded         | 12   | 7   |

Times are seconds from one `make formal` run on the shared 8-core machine,
which other jobs kept loaded to a load average of about 10. The proofs took 695 CPU seconds together, against the 900
seconds aimed at, and `make formal` ended after about 6 minutes, the mutant
equivalence of section 8 included.

`kd_evict_once` (`kd_evict` and `kd_axi`, 15 cycles) is no longer in the list,
because it took 1,228 seconds, more than the whole budget of the other proofs.
Run it by hand with `sby -f kd_evict_once.sby`. `kd_xbar_order.sby` also has a
task `induct`, which proves the crossbar order by 2-induction with bitwuzla
(`sby -f kd_xbar_order.sby induct`, 228 to 337 seconds, outside the list).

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
   either (`WalkWrites_A`).
2. `kd_slice_order`: two requests of one source to one line are marked first
   and second at the ingress. The second is answered only after the first
   (`SecondAfterFirst_A`), each is answered once, a load after a store of the
   pair returns the stored byte unless another store of the byte or a refused
   write came between (`LoadSeesStore_A`), and a load before a store never
   returns the store's value (`LoadMissesLater_A`). The order through
   `kd_xbar` is proved by `kd_xbar_order`, and because the crossbar keeps
   per-source order to each slice, the two proofs together cover the path
   from the core port to the slice.
3. `kd_release_bound`: a system release is answered with `XRSP_FENCE` no later
   than 16 cycles after it enters the slice (`ReleaseBound_A`), and every
   such answer closes an open release or acquire (`AnswerOpen_A`). A bound of
   13 cycles also passed at the same depth, so 16 is not shown to be tight.
4. `kd_l1d_fill`: a request is stale once an acquire (flash clear) has fired
   after its acceptance. A ghost mark follows each request through the request
   queue, the crossbar slot and the response buffer. A stale fill is never
   installed (`FillNotStale_A`), and a load hit never reads a line installed
   from a stale fill (`HitNotStale_A`). The remaining assertions are the
   invariants that make the induction close.
5. `kd_epoch_fresh`: a ghost bit per way is set when a fill installs the way
   while the MSHR current bit it reads at P4 is set, and every acquire clears
   all of them. A valid, full S way whose E equals the slice epoch must have
   its bit set (`FreshIsNew_A`). The tag array is followed through its write
   port. The MSHR view and the write-back state are free inputs.
6. `kd_xbar_order`: two requests of one symbolic source to one symbolic slice
   are marked in the two low tag bits. The first leaves the crossbar before the
   second, each leaves once, only at its own slice and only after it was
   accepted.
7. `kd_journal_bound`: a ghost counter measures each pass of `kd_journal`
   (drain or tag walk) from its start until the unit is idle again, and
   `PassBound_A` states that it never exceeds 64 cycles against a stand-in
   for the pipeline and the write-back buffer. `OpenHeld_A`, `IdleStarts_A`
   and `AckEachCycle_A` bound a release by two passes and one cycle per
   core (131 cycles) under that stand-in.
8. `kd_scope_bound` and `kd_fence_bound`: a fence is ready once every earlier
   request of the core has its response and, at system scope, every slice has
   acknowledged each message phase. The fence response of `kd_scope` comes no
   later than 2 cycles after the first ready cycle, and the core response of
   the core group no later than 3 cycles after it.

## 3 Reach of the Bounded Proofs

A bounded proof says nothing about a check that its depth cannot reach. Each
slice sby file has a task `reach`, which restates the covers of its checker as
failing assertions, so that abc bmc3 reports the shortest trace that reaches
each one. The following table gives the shortest traces found and what each
proof depth therefore covers.

| Proof              | Event                                              | First step | Found with                       |
|--------------------|----------------------------------------------------|------------|----------------------------------|
| `kd_dirty_once`    | Marker written to memory                           | 30         | two to three requests, prompt memory |
| `kd_dirty_once`    | Release or walk ends after the marked store's acknowledgement | not reached by step 31 | three requests, prompt memory |
| `kd_slice_order`   | Second of the pair answered                        | 22         | the `reach` task as committed     |
| `kd_slice_order`   | Load answered after a store of the pair            | not reached by step 27 | two requests, prompt memory |
| `kd_release_bound` | Release answered                                   | 21         | six requests, free memory         |
| `kd_release_bound` | Release older than 20 cycles                       | 29         | three requests, prompt memory     |
| `kd_release_bound` | Release older than 26 cycles                       | 35         | two requests, prompt memory       |

The slice needs 5 cycles after reset to initialize its tags, so the first
request enters at step 7, and a store to a line that is not cached is written
to memory only by an eviction, a walk or a release pass. The checks that need
a release or a walk to complete after the tracked store was acknowledged need
about 45 steps by the path length (store acknowledged at step 16, release
through the data stage, one pass, one write and its response). With three
requests and prompt memory, abc bmc3 took 305 seconds to reach step 31 and
had found no such trace when it was stopped there. `ReleaseWrites_A` and
`WalkWrites_A` are therefore not reached by `kd_dirty_once` and are checked in
simulation only (section 7). For the same reason a release pass at the formal
size (four journal entries or a walk of four sets, each way op with its
write and response, 131 cycles by the journal proof) is far beyond any
affordable depth. `kd_release_bound` therefore checks a 16-cycle bound for
a release into an idle slice only (the release is the only request, and no
walk is commanded), which its 26-cycle depth reaches for releases that enter
at steps 7 to 9. With one more request, a release that enters at step 7 took
28 cycles: a store that came after it was journaled before its pass started,
so the pass drained the line and waited for its write response (answer at
step 35). A 26-cycle bound fails there, and a depth that reaches a bound of
28 cycles (39 steps) was not affordable: the run that reached step 35 took
433 seconds.

Every check is clocked, so a run reports an event one step after the cycle in
which it happens, and a bounded run of depth N checks the events of steps 0
to N - 2.

## 4 Environment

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
| `kd_epoch_fresh` | As set by the acquire redesign in `kd_epoch_fv.sv`: fill, target and core ops carry their own source and four tags per set, the MSHR view, lock vector, current bits, write-back lookup, credits and stalls are free |
| `kd_journal_bound` | The pipeline takes an offered maintenance op after at most one refused cycle, every taken op leaves D2 7 cycles later and a scan reports 4 cycles later with free dirty ways |
| `kd_journal_bound` | Write-back credits never run short, every `kd_evict` entry retires within 4 cycles of its allocation, acknowledgements are always taken, and each core has at most one release open |

The request count and the prompt memory of the slice proofs cut the trace
space so that the depth reaches the first write of the tracked byte. With
three requests and free memory timing, abc bmc3 took 305 seconds to reach
step 29 of `kd_dirty_once`, still short of that write.

The stand-in of `kd_journal_bound` was checked against the real slice with
the task `standin` of `kd_release_bound.sby` (define `KD_FV_STANDIN`, four
requests and one walk command). It fails at step 5: an invalidate command in the first cycle after reset starts
a walk whose first scan op is refused for three cycles while the tags are
initialized, against the one refused cycle that the stand-in allows. Fills
and re-issued targets, which have priority over maintenance ops, can refuse
an op for longer still. The 131-cycle release bound of the journal proof is
therefore not established for the real slice.

## 5 Not Proved

* No slice proof is unbounded, and the bounded ones reach only the first
  26 to 32 cycles after reset with one or two requests (section 3). Release and walk
  completion after a store (`ReleaseWrites_A`, `WalkWrites_A`), loads that
  miss in the order proof, and releases behind a pass are not reached.
* Atomics, system acquires and the far-atomic channel are not driven in the
  slice proofs, and memory answers in the next cycle, so write combining
  against a slow write response and reordered responses of several writes
  are not covered there (`kd_evict_once` covers them for `kd_evict` and
  `kd_axi` to 15 cycles, outside `make formal`).
* The order proof reaches only pairs answered without a fill (two stores),
  since a load to a line that is not cached is answered after step 27.
* `kd_epoch_fresh` stays bounded at 20 cycles with the MSHR and write-back
  state free. abc bmc3 took 317 seconds to reach step 20 of the same model,
  so no deeper bound fits the budget, and the fault found earlier at step 38
  (section 6) would not be caught if it came back.
* Same-address order is not proved for the response network, and the
  composition of the crossbar and slice order proofs is an argument, not a
  proof.

## 6 Planted Faults

`formal/run_faults.sh` applies each fault of `faults.tsv` to a copy of the
sources and reruns its proof, which must fail with a counterexample. An
induction proof is rerun as a bounded check there, because a failed induction
step alone shows no trace. The following table lists the results.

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
| 9     | `kd_epoch_fresh` | An acquire may advance the epoch onto the floor          | caught by `FreshIsNew_A` at step 15  |
| 10    | `kd_epoch_fresh` | A fill installs full without its current bit             | caught by `FreshIsNew_A` at step 11  |
| 11    | `kd_dirty_once`  | `kd_evict` leaves a sent entry eligible to be sent again | caught by `MarkerOnce_A` at step 31  |
| 12    | `kd_release_bound` | `kd_journal` never raises an acknowledgement           | caught by `ReleaseBound_A` at step 25 |

Faults 1 to 3 are checked at 12 cycles and fault 4 at 10 cycles. Fault 6
puts two writes of one line on AXI. `NewestInMemory_A` alone sees it only
when their B responses also come in reverse order, in a counterexample of 17
cycles, so `OneWritePerLine_A` states the rule itself and catches the fault
within the 15-cycle bound.

The first unbounded run of `kd_epoch_fresh` found a design fault at step 38.
A re-issued system-scope store made a line S that had been filled non-S
before an advance, and kept its F and its old E. A scrub pass that had
visited the set while the line was non-S then let the epoch wrap onto that E.
The target store now clears F when it makes a line S. The 20-cycle bound is
too short to reach this trace again, so the bounded proof would not catch
the fault if it came back.

The table above was taken before the acquire redesign and before the slice
proofs existed. Faults 9 and 10 were rerun after it and are still caught. Fault 11 lets
`kd_evict` send an entry again, and `kd_dirty_once` catches it at step 31 by
`MarkerOnce_A` and `NoWriteAfterNewest_A`. Fault 12 never acknowledges a release, and `kd_release_bound`
catches it at step 25 by `ReleaseBound_A`, which shows that the depth reaches
the bound. No fault is planted for `kd_slice_order`.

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
| `kd_epoch_fresh_sva`   | The property of `kd_epoch_fresh` on the whole tag array, with the real MSHR current bit of each fill in place of the free one of the proof |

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
| `m002` | `kd_l1d`     | Registers without a reset start at zero in both copies, and every register is merged with its twin by induction | proved |
| `m008` | `kd_scope`   | Reset in the first cycle, outputs equal every cycle, abc pdr           | proved, unbounded |
| `m037` | `kd_epoch`   | Reset in the first cycle, free inputs, abc pdr                         | proved, unbounded |
| `m038` | `kd_epoch`   | Reset in the first cycle, free inputs, abc pdr                         | proved, unbounded |
| `m040` | `kd_journal` | Reset in the first cycle, abc pdr                                      | proved, unbounded |

Each miter was checked against a mutant that a test kills: `m009` in the
`kd_scope` miter, `m003` in the `kd_l1d` miter, `m039` in the `kd_journal`
miter and `m034` in the `kd_epoch` miter. Every one of them fails. The `m002`
proof holds for any equal start of the registers without a reset, which
covers the random start of simulation.

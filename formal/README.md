# Kaduna-L2 Formal Proofs

## 1 Design

The proofs run on the `KD_CFG_FORMAL` build (two cores, two slices, L1 of 4
sets by 2 ways with 2 MSHRs, L2 of 4 sets by 2 ways with 4 MSHRs). Each proof
has a wrapper module in this folder that instantiates the unit, drives its
inputs freely under the assumptions listed in section 3, keeps ghost state and
states the properties with `KD_PROVE`. Under `FORMAL` the macro gives an
immediate assertion for Yosys, and in simulation the same expression is a
concurrent assertion. Sources are read with `read_slang` and the defines
`FORMAL` and `KD_CFG_FORMAL`.

Flip-flops are split into single bits before the proof (`simplemap` after
`memory_map`), so that the unused bits of wide payloads drop out of the model.

## 2 Results

The following table lists the proofs that `make formal` runs. An unbounded
result holds for every trace from reset. A bounded result holds for every
trace of the stated number of cycles, reset included.

| Proof            | Unit                  | Property                                          | Engine                  | Reach             | Time  |
|------------------|-----------------------|---------------------------------------------------|-------------------------|-------------------|-------|
| `kd_l1d_fill`    | `kd_l1d`              | No fill older than the core's last acquire        | smtbmc yices, induction | unbounded (k = 2) | 16    |
| `kd_xbar_order`  | `kd_xbar`             | Per-source request order, no loss or duplication  | smtbmc yices, BMC       | 10 cycles         | 38    |
| `kd_evict_once`  | `kd_evict`, `kd_axi`  | A dirty byte reaches memory once, newest value, one write per line on AXI | smtbmc yices, BMC | 15 cycles | 1,228 |
| `kd_scope_bound` | `kd_scope`            | A fence completes within 2 cycles once ready      | abc pdr                 | unbounded         | 1     |
| `kd_fence_bound` | `kd_core_group`       | A fence is answered within 3 cycles once ready    | smtbmc yices, BMC       | 16 cycles         | 79    |
| `kd_epoch_fresh` | `kd_l2tag`, `kd_epoch` | No full S line with E equal to the epoch holds data read before the last advance | smtbmc yices, BMC | 20 cycles | 147 |

Times are wall-clock seconds on a shared 8-core machine. Every proof has a
timeout of 290 seconds, after which it counts as failed, except
`kd_evict_once`, whose timeout is 1,500 seconds. Its time was taken with the
machine loaded about threefold by other builds, and without the
`OneWritePerLine_A` property the same proof took 57 seconds on a quieter
machine.

`kd_xbar_order.sby` also has a task `induct`, which adds the invariants
described under item 2 below (define `KD_FV_INDUCT`) and proves the same
properties by 2-induction with bitwuzla. Run it from this folder with
`sby -f kd_xbar_order.sby induct`. It passed in 228, 278 and 337 seconds and
timed out twice at 290 seconds under load, so it has a timeout of 600 seconds
and is not in the default run.

The properties are stated as follows.

1. `kd_l1d_fill`: a request is stale once an acquire (flash clear) has fired
   after its acceptance. A ghost mark follows each request through the request
   queue, the crossbar slot and the response buffer. A stale fill is never
   installed (`FillNotStale_A`), and a load hit never reads a line installed
   from a stale fill (`HitNotStale_A`). The remaining assertions are the
   invariants that make the induction close.
2. `kd_xbar_order`: two requests of one symbolic source to one symbolic slice
   are marked in the two low tag bits. The first leaves the crossbar before the
   second, each leaves once, only at its own slice and only after it was
   accepted. In the `induct` task, ghost state records the slot, queue
   position and pipeline stage of each tracked request, and the invariants on
   it close the induction.
3. `kd_evict_once`: one symbolic line and one byte lane per half are tracked.
   One write-back of the line is picked as the tracked store and carries a
   marker value in the tracked byte. The marker is written to memory at most
   once, only if that store made the byte dirty, and once every write has its
   B response, memory holds the newest value written to the byte. An AW of the
   tracked line is never sent while an earlier write of the line still waits
   for its B response (`OneWritePerLine_A`), because two such writes may land
   in either order.
4. `kd_epoch_fresh`: a ghost bit per way is set when a fill installs the way
   while the MSHR current bit it reads at P4 is set, and every advance clears
   all of them. A valid, full S way whose E equals the slice epoch must have
   its bit set (`FreshIsNew_A`). The tag array is followed through its write
   port. The property covers the fill sampling of E and F, the store rules,
   the scrubber and the wrap guard, since a wrap of the two-bit epoch takes
   four advances. The current bits and the rest of the MSHR and write-back
   state are free inputs, so the MSHR rule that sets the bit only at read
   issue is not part of this proof.
5. `kd_scope_bound` and `kd_fence_bound`: a fence is ready once every earlier
   request of the core has its response and, at system scope, every slice has
   acknowledged each message phase. The fence response of `kd_scope` comes no
   later than 2 cycles after the first ready cycle, and the core response of
   the core group no later than 3 cycles after it. Both bounds are tight,
   because each proof fails with one cycle less.

## 3 Environment

The following table lists what each wrapper assumes of the inputs it drives.

| Proof            | Assumption                                                                          |
|------------------|-------------------------------------------------------------------------------------|
| all              | Reset is low in the first cycle only                                                |
| `kd_l1d_fill`    | Sixteen lines (four per L1 set), request id zero and no fence on the request port   |
| `kd_l1d_fill`    | Fence messages and fence completions idle, since they touch no tag or MSHR state    |
| `kd_l1d_fill`    | The crossbar and slices hold at most 4 requests and answer each once with its own tag, kind, core and slice, within the L1 credits |
| `kd_fence_bound` | Sixteen lines and request id zero, the crossbar and slices as for `kd_l1d_fill` with fence messages answered by `XRSP_FENCE`, and enable held high once raised |
| `kd_scope_bound` | Responses come only for open accesses and messages, and the L1 takes the flash clear and the fence response when nothing is open |
| `kd_xbar_order`  | Requests carry their own core as source, with the payload beyond op, address and tag tied off because the crossbar does not read it. Ingress credits are honoured and the response network is idle |
| `kd_evict_once`  | Write-backs use lines 0 to 3, respect the credits and are never clean, and a full line carries the newest value in its clean bytes |
| `kd_evict_once`  | Memory takes W beats behind their AW and lands a write at its B response, and reads are idle |
| `kd_epoch_fresh` | Fill, target and core ops carry their own source and four tags per set, with data, tag and source core tied off. The MSHR view, lock vector, current bits, write-back lookup, credits and stalls are free. A re-issued target finds its line at its entry's way, as `InternalOnOwnWay_A` checks in simulation. Far and maintenance ops are idle |

## 4 Not Proved

The journal, system releases in the slice and atomics are not built yet, and
the slice epoch is proved on `kd_l2tag` and `kd_epoch` only, so no property
is proved on the whole `kd_l2slice`. The following gaps remain.

* No dirty byte lost or written twice is proved on the write-back path from
  `kd_evict` to memory only, and only to 15 cycles. Stores merged in the slice
  data array, fills and forwards are not covered. An unbounded proof with abc
  pdr timed out after 20 minutes, and bounded runs to 18 and 20 cycles with
  smtbmc yices and abc bmc3 had not passed step 16 when they were stopped
  after 4 to 14 minutes.
* No stale fill is proved at the L1 and, to 20 cycles, at the slice tags
  (`kd_epoch_fresh`). An unbounded `abc pdr` run of the same property
  (`sby -f kd_epoch_fresh.sby pdr`) found the fault described below at step
  38. After the fix it was stopped undecided at frame 15 after 1,700 seconds,
  so the property is proved to 20 cycles only. The MSHR current bit and the
  write-back current bit are not proved.
* Same-address order is proved for the request crossbar. The order inside the
  slice (ingress, replay, target lists) is not covered, and neither is the
  response network.
* Release completion is proved only as the bounded progress of a fence once
  its responses are in, unbounded at `kd_scope` and to 16 cycles at the core
  group. No proof shows that a response ever arrives, which is a liveness
  property, and the system release drain in the slice is not built.
* The `KD_PROVE` properties compile as concurrent assertions in Verilator, but
  no simulation drives the wrappers.

## 5 Planted Faults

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

## 6 Mutant Equivalence

Two mutants of `dv/mutants.tsv` survive every test because they cannot
change any output. `formal/run_equiv.sh` plants each in a copy, from its row
of the table, and proves it equal to the original on the `KD_CFG_FORMAL`
build. The following table lists the results.

| Mutant | Unit       | Method                                                                 | Result |
|--------|------------|------------------------------------------------------------------------|--------|
| `m002` | `kd_l1d`   | Yosys `equiv_make` and `equiv_simple`, every matched net and register except the mutated `drain_rsp` | see `dv/mutants.tsv` |
| `m008` | `kd_scope` | Miter of both copies on shared inputs, reset in the first cycle, outputs equal every cycle, abc pdr | proved, unbounded |

The miter of `m008` fails with a counterexample at step 4 when `m009` is
planted instead, so it can tell two designs apart.

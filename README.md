# Kaduna-L2

Kaduna-L2 is the scoped release-consistency cache hierarchy of a mobile GPU
shader cluster. Eight cores each have a write-through L1, and a crossbar
connects them to a 2 MiB write-back L2 of four slices with AXI4 ports to
memory. System-scope releases write back only the dirty bytes of journaled
lines, and system-scope acquires make clean shared lines stale by advancing a
per-slice epoch, so neither needs a full flush or invalidate. The design is
hand-written SystemVerilog for one 533 MHz clock in ASAP7.

```
  core0  core1  core2  core3  core4  core5  core6  core7
    |      |      |      |      |      |      |      |
 +------+------+------+------+------+------+------+------+
 |scope |scope |scope |scope |scope |scope |scope |scope |
 |L1    |L1    |L1    |L1    |L1    |L1    |L1    |L1    |
 +------+------+------+------+------+------+------+------+
    |      |      |      |      |      |      |      |
 +-------------------------------------------------------+
 |          kd_xbar   8x4 requests, 4x8 responses        |
 +-------------------------------------------------------+
        |              |              |              |
 +------------+ +------------+ +------------+ +------------+
 | slice 0    | | slice 1    | | slice 2    | | slice 3    |
 | tag  data  | | tag  data  | | tag  data  | | tag  data  |
 | mshr evict | | mshr evict | | mshr evict | | mshr evict |
 | journal    | | journal    | | journal    | | journal    |
 | epoch      | | epoch      | | epoch      | | epoch      |
 | atomic axi | | atomic axi | | atomic axi | | atomic axi |
 +------------+ +------------+ +------------+ +------------+
   |       |      |       |      |       |      |       |
  AXI4    far    AXI4    far    AXI4    far    AXI4    far
          atomic         atomic         atomic         atomic

 APB4 --> kd_csr --> irq    (commands, error log, counters)
```

## Features

Built and tested:

- Eight 16 KiB, 4-way write-through L1s with 16 MSHRs, non-allocating reads
  when the MSHRs are full, one-cycle flash invalidate and epoch-tagged fills
- Workgroup-scope loads served by the L1, device- and system-scope loads
  and every store sent through to the L2, and device and system fences
  sequenced per core
- An 8x4 request and 4x8 response crossbar with per-output ordered input
  buffers, a two-stage allocator and credit flow control
- Four 512 KiB, 16-way L2 slices with tree PLRU, a 64-bit dirty byte mask per
  line and a five-stage tag pipeline with replay that never stalls: every op
  takes its response credits at P0, and every unit offers its ops from a
  register
- 48 MSHRs per slice with ordered target lists, stores that allocate without a
  fetch, and fills merged under the dirty mask
- A 32-entry write-back and write-combining buffer per slice with partial-line
  writes under WSTRB and forwarding of fresh lines to reads
- Four 256-bit AXI4 master ports with out-of-order, interleaved read data,
  every channel output driven from a flop
- A 1,024-entry dirty-line journal per slice that drives system releases,
  with an overflow tag walk, watermark drains, flush-all and invalidate-all
- A 4-bit slice epoch per slice. A system acquire never stalls the slice. It
  advances the epoch only when a fill may have left a fresh S line since the
  last advance, and otherwise only clears the MSHR and write-back current
  bits. Acquires that meet the wrap guard are parked and share one later
  advance. A scrubber retires stale lines in idle slots and is pressed ahead
  of core requests when it falls behind.
- Workgroup- and device-scope atomics (add, and, or, xor, signed and
  unsigned min and max, exchange, compare-and-swap on 32- and 64-bit words)
  in a two-stage ALU in each slice, and system-scope atomics on the
  far-atomic channel
- APB4 registers for commands, journal thresholds, the error log and
  48-bit counters (epoch advances per slice included), described in
  `sw/kd_regs.h`

The ports and registers are specified in the Kaduna-L2 Interface
Specification, the microarchitecture in the Kaduna-L2 Specification, the
review of the architecture in the Kaduna-L2 Design Review and the test plan
with its cover points in the Kaduna-L2 Test Plan. The protocol models are
described in the Kaduna-L2 Protocol Models and the reference model in the
Kaduna-L2 Reference Model, all of them under `doc`. The proofs are described
in the Kaduna-L2 Formal Proofs under `formal`.

## Build and test

The tests use Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
Verible. The full build is the default, and `KD_CFG_FORMAL` or
`KD_CFG_REDUCED` selects a smaller one. The test command is `make ci`.

| Target        | Runs                                                              |
|---------------|-------------------------------------------------------------------|
| `make ci`     | `lint`, `elab`, `test`, `coverage` and `mutants`, with `formal` beside them, as in CI |
| `make lint`   | Verilator `-Wall` and slang on each shipped build, and Verible     |
| `make elab`   | Yosys reads the whole design and checks latches, loops and drivers, and the table of paths through units is current |
| `make test`   | Self-checking unit and top-level tests on fixed seeds, built with coverage counters except the builds marked `coverage=no` |
| `make coverage` | Merges the coverage of the last `make test` and reports lines, branches and cover points |
| `make formal` | SymbiYosys proofs of `formal/proofs.list` and the mutant equivalence proofs |
| `make mutants`| Planted one-line faults from `dv/mutants.tsv`, each in a copy      |
| `make boundary-paths` | Writes the table of paths from an input to an output of each layout block, with their budgets (Kaduna-L2 Specification, section 9.11) |
| `make sweep`  | The random test of every operation on generated seeds of one build (outside CI) |
| `make model`  | rumur models of the release and acquire protocol (outside CI)     |
| `make synth`  | ASAP7 synthesis and slow-corner timing before placement (outside CI) |
| `make synth-hier` | The same with the hierarchy kept (outside CI)                 |
| `make pnr`    | Layout of the reduced build unit by unit, and its report (outside CI) |
| `make pnr-clock` | Clock tree of one block (`PNR_BLOCK`), its insertion delay and spread per sink kind (outside CI) |
| `make gates`  | Icarus reset check of each laid-out block from unknown state (outside CI) |
| `make gates-synth` | The same reset check on the synthesized netlists of the units in `GATES_TOP_UNITS` (outside CI) |
| `make gates-top` | A top-level test of the reduced build with the unit netlists in place of their RTL (outside CI) |

Builds compile their C++ at `-O1` unless their line in a test list gives
another level (`cxx=-O0`). A build line with `coverage=no` leaves out the
coverage counters, and its tests write no coverage data. The top-level
builds `top_full` and `top_formal` and the formal slice bring-up build
`l2slice_formal` are such builds. Without their data, the merged coverage of
the last whole CI run kept every line, branch and cover point hit. Without
counters, `top_full` took 681 CPU seconds to build on this release, and
`top_reset`, `top_uc1` and `top_allops_harmattan` took 55 seconds together,
against 1,080 and 86 seconds with counters in that run. Seven tests of
`top_formal` took 24.5 CPU seconds without counters and 48.3 with them.
When `ccache` is on the path, every build and
every mutant copy share one compiler cache in `build/ccache`. In `make ci`
the equivalence proofs run once, in the mutant step, which proves each
equivalent row of its units in place of a test.

In `make ci` the mutants run after `make test`. A mutant copy is built
exactly as the test build of its row, coverage counters as there, so the
results of `make test` serve as the clean runs of the mutant tests, and each
copy finds the files that its fault leaves unchanged in the cache. For this
every build joins its generated C++ into two output groups whatever its job
count, because Verilator would otherwise make one group in a copy, which
builds with one job, and miss the cache. A test that `make test` did not run
still gets its clean run in a copy, as in `make mutants` alone.

`make sweep` runs the random test of every operation on `SWEEP_COUNT`
generated seeds from `SWEEP_FIRST` (200 from 0 by default) on the build
`SWEEP_BUILD` (`top_formal`), `SWEEP_JOBS` at a time (one per core by
default), and prints each failing seed with its first error and its full
plusargs. `SWEEP_TEST` selects another test of the top-level bench (`mix`
and `release_bresp_mix` are swept as well) and `SWEEP_ARGS` gives plusargs
that replace or add to those of each seed. Seed N runs with `+seed=sweepN`,
the backpressure `+ready=70 +far_ready=60` when N is even and `+ready=50
+far_ready=40` when it is odd, `+verilator+seed+` 7919 N + 13 and
`+verilator+rand+reset+2`. Verilator takes a seed below 2^31, so from
N = 271182 up the Verilator seed is (7919 N + 12) mod (2^31 - 1) + 1, which
gives the same value as 7919 N + 13 for every lower N. Seeds of the mix test with N mod 4 equal to 2
or 3 also take `+atomics=15`, and those equal to 3 take `+far_latency=300`.
The following table gives the requests per kernel of each test and build.

| Test | `top_formal` | `top_reduced` | `top_full` |
|------|--------------|---------------|------------|
| `allops` | 1,500 | 3,000 | 600 |
| `mix` | 1,500 | 2,000 | 2,000 |
| `release_bresp_mix` | 800 | 1,000 | 1,500 |

A `seeds` line of a test list gives the same seeds as named tests, so that
`seeds formal_allops_s top_formal 1000 60 +test=allops +requests=600` adds
`formal_allops_s1000` to `formal_allops_s1059`, each with 600 requests per
kernel. The seed lines of `dv/tb/tests_seeds.list` run in `make test`: 60
seeds of the formal build, 60 of the reduced build and 20 of the full build,
so that a fault met by one seed in twenty on the formal or reduced build is
caught with a probability of 95 %.

### Random test of every operation

The random test of every operation (`+test=allops`) runs every kind of
request together under AXI and far-channel backpressure with injected read,
write and far errors, host writes between kernels, system fences, commands
and threshold changes. The reference model gives the legal values of every
load and atomic and of every byte written to memory, and the slice checkers
of `formal/` run bound into every slice. The following table gives the
sweeps over generated seeds, measured with `make sweep`. The rows of the
last release ran on its RTL. The rows of this release ran on its RTL and
top-level testbench, with the same-set follow, the bounded maintenance wait,
the register-file payload stores of the ingress, the crossbar input buffers
and the MSHR target lists, and the memory judged at the ports. Before the
stores were merged, the slice P0 rules alone also passed formal sweep1000
to sweep1099. The rows of the follow pairs ran on the RTL with ops of one set
two cycles apart and the fill yield, and earlier states of that RTL also
passed formal sweep730000 to sweep730199, formal mix sweep730000 to
sweep730039 and reduced sweep740000 to sweep740053. The rows of the merged tree ran on
the follow pairs together with the registered journal offer, the registered
answers and credit of `kd_l2rspq` and the ingress issue read formed from
flop compares. The last rows ran on the `kd_l2data` response driven from
flops, the P0 grants of `kd_l2tag` formed for each value of their late terms
and the testbench with the follow-pair cover points.

| Tree | Build | Seeds | Requests per kernel | Failed | Make target |
|------|-------|-------|---------------------|--------|-------------|
| Last release | `top_formal` | sweep0 to sweep999 | 1,500 | 0 | `make sweep SWEEP_COUNT=1000` |
| Last release | `top_reduced` | sweep0 to sweep199 | 3,000 | 0 | `make sweep SWEEP_BUILD=top_reduced SWEEP_COUNT=200` |
| Last release | `top_full` | sweep0 to sweep89 | 600 | 0 | `make sweep SWEEP_BUILD=top_full SWEEP_COUNT=90` |
| This release | `top_formal` | sweep2000 to sweep2199 | 1,500 | 0 | `make sweep SWEEP_FIRST=2000 SWEEP_COUNT=200` |
| This release | `top_reduced` | sweep2000 to sweep2049 | 3,000 | 0 | `make sweep SWEEP_BUILD=top_reduced SWEEP_FIRST=2000 SWEEP_COUNT=50` |
| This release | `top_full` | sweep2000 to sweep2023 | 600 | 0 | `make sweep SWEEP_BUILD=top_full SWEEP_FIRST=2000 SWEEP_COUNT=24` |
| This release | `top_formal` | sweep700000 to sweep700149 | 1,500 | 0 | `make sweep SWEEP_FIRST=700000 SWEEP_COUNT=150` |
| This release | `top_reduced` | sweep720000 to sweep720039 | 3,000 | 0 | `make sweep SWEEP_BUILD=top_reduced SWEEP_FIRST=720000 SWEEP_COUNT=40` |
| Follow pairs | `top_formal` | sweep730200 to sweep730299 | 1,500 | 0 | `make sweep SWEEP_FIRST=730200 SWEEP_COUNT=100` |
| Follow pairs | `top_reduced` | sweep740060 to sweep740083 | 3,000 | 0 | `make sweep SWEEP_BUILD=top_reduced SWEEP_FIRST=740060 SWEEP_COUNT=24` |
| Merged tree | `top_formal` | sweep750000 to sweep750199 | 1,500 | 0 | `make sweep SWEEP_FIRST=750000 SWEEP_COUNT=200` |
| Merged tree | `top_reduced` | sweep752000 to sweep752039 | 3,000 | 0 | `make sweep SWEEP_BUILD=top_reduced SWEEP_FIRST=752000 SWEEP_COUNT=40` |
| Merged tree | `top_full` | sweep754000 to sweep754023 | 600 | 0 | `make sweep SWEEP_BUILD=top_full SWEEP_FIRST=754000 SWEEP_COUNT=24` |
| Registered data response and restructured P0 | `top_formal` | sweep760000 to sweep760199 | 1,500 | 0 | `make sweep SWEEP_FIRST=760000 SWEEP_COUNT=200` |
| Registered data response and restructured P0 | `top_reduced` | sweep762000 to sweep762039 | 3,000 | 0 | `make sweep SWEEP_BUILD=top_reduced SWEEP_FIRST=762000 SWEEP_COUNT=40` |
| Registered data response and restructured P0 | `top_full` | sweep764000 to sweep764023 | 600 | 0 | `make sweep SWEEP_BUILD=top_full SWEEP_FIRST=764000 SWEEP_COUNT=24` |

Before the fixes below, 37 of the 200 formal seeds and 8 of 40 reduced
seeds failed. On the last release reduced sweep79 failed, and on the merge
of the slice pipeline that never stalls formal sweep1 and reduced sweep41
failed (sweep41 with the error log kind of sweep79, not reproduced since the
binary that showed it was rebuilt). Each
fault found is listed below with its directed test, and each traced seed is
a named test in `dv/tb/tests_allops.list`.

| Fault | Where | Seeds | Directed test |
|-------|-------|-------|---------------|
| A read error was logged with the fill at the last beat, so a held second beat delayed `ERR_STATUS` and `ERR_ADDR` past their 8-cycle bound. It is now logged one cycle after the first failing R beat | RTL (`kd_axi`, `kd_mshr`, `kd_l2slice`) | formal sweep104 | `formal_error_log_held_beat` |
| The reference model settled a store's own-core entry before the store was answered, so a store answered with `err` still hid the older bytes from its core's later loads (empty legal sets) | Reference model | formal sweep40, 57, 77, 82, 103, 120; reduced sweep7 | `formal_failed_store_floor`, `ref_model_atomics` |
| The slice order checker expected a load to see its core's earlier store even when that store was answered with `err` | Checker (`kd_slice_order_sva`) | formal sweep2, 3, 14, 21, 25, 44 | `formal_store_read_error` |
| The dirty byte checker counted an acknowledgement with `err` as a store that a release owes memory | Checker (`kd_dirty_once_sva`) | formal sweep92 | `formal_release_refused_store` |
| The AXI memory of the testbench failed every read of a line with a write still unanswered, though a read checked before the write-back was placed, with a merge mask covering its strobes, may pass it (Interface Specification, section 11.1). The memory now lets such a read pass and returns each written byte old or new at random, and the reference model judges the loads (see the sweeps with the memory judged at the ports below) | Testbench | formal sweep41, 55, 127, 161, 195; full sweep5 | `formal_read_behind_drain` |
| The reference model kept a store dirty after a later system atomic of its word had written the word back, so a flush check found no write to explain memory | Reference model | reduced sweep37 | `formal_far_atomic_twin_stores` (passes before the fix too, see the known issues) |
| The error log check counted the last beat of a failed read as a new error. A read whose first beat failed before a clear and whose last beat came after it made the testbench expect that beat to be logged, so the far error that the slice rightly logged next was taken as wrong | Testbench | reduced sweep79 | `formal_error_log_beat_after_clear` |
| The reference model's write log took a value matching several stores as the earliest of them and settled every store before it, though another core's store could be written later | Reference model | formal sweep69 and sweep78 of the tree with the registered `kd_l1d` boundary | `ref_model_atomics` |
| The reference model deleted a device atomic's record once it was clean and no core could read it, though an older store of another core that the atomic had read stayed dirty, so a flush check found no write to explain the atomic's result in memory | Reference model | formal sweep1 of the tree with the no-stall slice pipeline | `ref_model_atomics`, `formal_allops_sweep1_flush` |

The sweeps found no fault in the RTL apart from the error log. The testbench
now fails the first read, write and far atomic of every kernel, so that each
error minimum holds on every seed, which changed the stimulus of every seed
after the first transfers. The named seeds above therefore no longer replay
their first failures, and `ref_model_atomics` keeps the two reference model
cases of the table.

Three other RTL faults were found while merging this release and are fixed,
each with its test in the design review table:

| Fault | Found by | Test |
|-------|----------|------|
| The head of the slice response queue is the read register of its RAM, so a response waiting behind a stopped response port was sent with undefined data on the register-file macros. The head row is now read again in every cycle that it waits | `make gates-top` with the ASAP7 RAM wrappers, then the behavioral RAM model returning unknown data | `l2slice_target_stall`, `l2slice_target_stall_full` |
| A system acquire read the tag row of its slice number, which may be the row written in the same cycle, and `MshrLineResident_A` judged its unused lookup. Ops without a set now read no row, and the check covers ops with a set | The behavioral RAM model returning unknown data (`l2slice_random_acquire_formal`) | `l2slice_acquire_over_mshr`, `l2slice_acquire_over_mshr_formal` |
| The timing revision of `kd_evict` registered the current clear once more, though the clear now leaves `kd_epoch` from a flop, so the write-back current bits cleared a cycle later than the Kaduna-L2 Specification, section 5.9.2, requires | `l2slice_acquire_formal` and the other clear window tests | `l2slice_clear_window_sweep_formal` |

### Mix tests

The mix test (`+test=mix`) runs two kernels of random loads, stores and
fences, with atomics and a slow far memory on some seeds, and
`release_bresp_mix` runs release traffic with failed writes followed by a
clean flush. Both are checked by the reference model and the slice
checkers as above. The following table gives their sweeps on the last
release and on the tree of this release, as for the random test of every
operation.

| Tree | Test | Build | Seeds | Requests per kernel | Failed | Make target |
|------|------|-------|-------|---------------------|--------|-------------|
| Last release | `mix` | `top_formal` | sweep0 to sweep799 | 1,500 | 0 | `make sweep SWEEP_TEST=mix SWEEP_COUNT=800` |
| Last release | `mix` | `top_reduced` | sweep0 to sweep99 | 2,000 | 0 | `make sweep SWEEP_TEST=mix SWEEP_BUILD=top_reduced SWEEP_COUNT=100` |
| Last release | `mix` | `top_full` | sweep0 to sweep49 | 2,000 | 0 | `make sweep SWEEP_TEST=mix SWEEP_BUILD=top_full SWEEP_COUNT=50` |
| Last release | `release_bresp_mix` | `top_formal` | sweep0 to sweep399 | 800 | 0 | `make sweep SWEEP_TEST=release_bresp_mix SWEEP_COUNT=400` |
| This release | `mix` | `top_formal` | sweep2000 to sweep2199 | 1,500 | 0 | `make sweep SWEEP_TEST=mix SWEEP_FIRST=2000 SWEEP_COUNT=200` |
| This release | `mix` | `top_reduced` | sweep2000 to sweep2049 | 2,000 | 0 | `make sweep SWEEP_TEST=mix SWEEP_BUILD=top_reduced SWEEP_FIRST=2000 SWEEP_COUNT=50` |
| This release | `mix` | `top_full` | sweep2000 to sweep2011 | 2,000 | 0 | `make sweep SWEEP_TEST=mix SWEEP_BUILD=top_full SWEEP_FIRST=2000 SWEEP_COUNT=12` |
| This release | `release_bresp_mix` | `top_formal` | sweep2000 to sweep2049 | 800 | 0 | `make sweep SWEEP_TEST=release_bresp_mix SWEEP_FIRST=2000 SWEEP_COUNT=50` |
| This release | `mix` | `top_formal` | sweep710000 to sweep710099 | 1,500 | 0 | `make sweep SWEEP_TEST=mix SWEEP_FIRST=710000 SWEEP_COUNT=100` |
| This release | `release_bresp_mix` | `top_formal` | sweep730000 to sweep730059 | 800 | 0 | `make sweep SWEEP_TEST=release_bresp_mix SWEEP_FIRST=730000 SWEEP_COUNT=60` |
| Merged tree | `mix` | `top_formal` | sweep751000 to sweep751059 | 1,500 | 0 | `make sweep SWEEP_TEST=mix SWEEP_FIRST=751000 SWEEP_COUNT=60` |
| Merged tree | `release_bresp_mix` | `top_formal` | sweep753000 to sweep753059 | 800 | 0 | `make sweep SWEEP_TEST=release_bresp_mix SWEEP_FIRST=753000 SWEEP_COUNT=60` |
| Registered data response and restructured P0 | `mix` | `top_formal` | sweep761000 to sweep761059 | 1,500 | 0 | `make sweep SWEEP_TEST=mix SWEEP_FIRST=761000 SWEEP_COUNT=60` |
| Registered data response and restructured P0 | `release_bresp_mix` | `top_formal` | sweep763000 to sweep763059 | 800 | 0 | `make sweep SWEEP_TEST=release_bresp_mix SWEEP_FIRST=763000 SWEEP_COUNT=60` |

### Memory judged at the ports

The AXI memory of the testbench watches only the AXI ports. It fails a write
of a line whose earlier write has no B response yet, and it answers a read
that meets a waiting write of its line with the old or the new value of each
written byte at random, as the Kaduna-L2 Interface Specification, section
11.1, allows. A fill that kept such a byte would give a load a stale value,
which the reference model rejects. Each top-level test prints how many reads
met a write and how many of the bytes at stake were returned new. The
following table gives the sweeps run with this memory on the RTL of the last
release. The sweeps of this release above use the same memory.

| Test | Build | Seeds | Requests per kernel | Failed | Reads that met a write | Bytes returned new | Make target |
|------|-------|-------|---------------------|--------|------------------------|--------------------|-------------|
| `allops` | `top_formal` | sweep0 to sweep99 | 1,500 | 0 | 5,359, in every seed | 69,004 of 137,557 | `make sweep SWEEP_COUNT=100` |
| `mix` | `top_formal` | sweep0 to sweep49 | 1,500 | 0 | none | none | `make sweep SWEEP_TEST=mix SWEEP_COUNT=50` |
| `release_bresp_mix` | `top_formal` | sweep0 to sweep29 | 800 | 0 | 214, in every seed | 3,270 of 6,610 | `make sweep SWEEP_TEST=release_bresp_mix SWEEP_COUNT=30` |
| `allops` | `top_reduced` | sweep0 to sweep19 | 3,000 | 0 | 907, in every seed | 13,809 of 27,756 | `make sweep SWEEP_BUILD=top_reduced SWEEP_COUNT=20` |

The 152 tests of `top_formal` in the test lists also pass with it, and
`formal_read_behind_drain` now checks that each of its held reads met the
write and that the load still returns the stored bytes. No read of the mix
test met a write, so that test does not exercise the case. The reduced seeds
ran 61,944 to 74,112 cycles with 4 or 5 epoch wraps each.

Tests that are expected to fail are listed in `dv/known_failures.txt`. They
run in every `make test` and are counted apart from the passing and failing
ones.

## Measured results

The following figures were measured on the full build of this release, in the
clean-clone run of `bash .ci/run` given below.

| Measurement | Target | Result | Make target |
|-------------|--------|--------|-------------|
| Use case 1: lines per cycle returned by the slices for L2-resident reads | at least 3.6 | 3.86 | `make test` (`top_uc1`) |
| Use case 2: read-data beats busy per port for streaming misses | at least 90 % | 96.4 % on the slowest port (98.4 % before the MSHR choice moved to P2 and fills waited for their target lists) | `make test` (`top_uc2`) |
| Use case 2 with the eight streams aligned on one set of one slice at every step, at most 200 loads outstanding per core | at least 90 % | 93.8 % on the slowest port, at a peak of 49 loads outstanding per core (55.2 % before ops of one set could follow two cycles apart) | `make test` (`top_uc2_aligned`) |
| Use case 3: cycles from acceptance to completion of a system release after 256 partial line writes | at most 400 | 291 | `make test` (`top_uc3_sparse_release`) |
| Use case 3: dirty bytes written exactly once, clean bytes never written | every byte | every byte | `make test` (`top_uc3_sparse_release`) |
| Use case 4: stale clean lines hit after a system acquire, GPU dirty bytes lost in the refill merge | none | none | `make test` (`top_uc4_host_rewrite`) |
| Use case 4: system acquire latency at the core port, mean and longest of 303 | none set | 421 and 1,242 cycles (407 and 1,439 on the last release, 389 and 1,343 before the slice pipeline that never stalls and the registered AXI outputs, 412 and 1,581 before the registered `kd_l1d` boundary and `kd_epoch` clear, 649 and 1,937 with the design in which an acquire replayed at the ingress head) | `make test` (`top_uc4_host_rewrite`) |
| Eight system acquires at one kernel boundary under read traffic | one advance per slice | one advance per slice | `make test` (`top_acq_burst`) |
| Use case 5: forbidden outcomes of the MP, SB and IRIW litmus tests, 300 iterations each | none | none | `make test` (`top_litmus_*`) |
| Use case 6: release through the tag walk after the journal overflows, byte-exact | passes | passes at a limit of 16 and of 1,024 | `make test` (`top_uc6_overflow_low`, `top_uc6_overflow_full`) |
| Crossbar requests accepted per slice port, uniform saturated traffic | at least 0.92 | 0.966 to 0.982 | `make test` (`xbar_throughput`) |
| Crossbar responses accepted per slice port, uniform saturated traffic | at least 0.92 | 0.994 to 0.996 | `make test` (`xbar_throughput`) |
| L1 hits accepted per cycle | 1 | 1 (2,000 in 2,000 cycles) | `make test` (`l1d_directed`) |
| Core ready after reset | at most 576 cycles | 516 cycles | `make test` (`top_reset`) |
| Cycles a core request waited on a full outstanding-request counter in `kd_scope` | none set | 0 in `top_uc1` and the use case 2 and 3 tests, at most 517 per core and run under the backpressure and errors of `*_allops_*` | `make test` |
| RTL lines and branches hit, all builds with counters merged | at least 90 % each | 2,785 of 2,786 lines and 1,021 of 1,022 branches after the excluded lines of `dv/coverage_exclusions.txt` | `make coverage` |
| Cover points of the test plan hit | every one | 150 of 150 | `make coverage` |
| Mutants killed or proved equivalent | every one, at most 2 waived | 39 killed and 5 proved equivalent of 44 standing rows, none survived or waived | `make mutants` |

The cover point count and the `top_uc2_aligned` row come from `make test`
and `make coverage` of this tree with two jobs, outside that run, in which
496 tests passed beside the 1 known failure.

The system acquire latency runs from the fence's acceptance to its response,
so it includes the wait for the core's own earlier loads. One of the acquire
tests that must push the epoch onto the wrap guard does not reach it (see
the known issues).

The mutant figures are from the CI run given below, where every row ran on
its line in this release: 39 killed and 5 proved equivalent. The miter of
m040 starts both copies with the same RAM contents and resolves their
undefined reads alike, and the same miter fails with the killed m039 planted
instead. m024 is killed on the bring-up bench, m041 on
`l2slice_release_formal` and m042 on `formal_release_bresp`.

The proofs run on the `KD_CFG_FORMAL` build, except one task of
`kd_answer_bound` on the full build, and are listed in the Kaduna-L2 Formal
Proofs. The following table gives what each of the four required
properties reached with `make formal`. A narrow scenario fixes the requests
of a trace (for example one store, then a walk command), so that its depth
exceeds the longest trace the scenario allows.

| Property | Proof | Reach |
|----------|-------|-------|
| No dirty byte is lost or written twice | `kd_dirty_once`, whole slice | 32 cycles with free requests, where neither a write of the tracked byte nor a release or walk after the tracked store is reached (the latter first reached at steps 47 and 48 in the narrow scenarios). The store-then-walk scenario is covered past its longest trace (53 cycles, every trace done by step 49), and so is the store-then-release scenario (61 cycles, every trace done by step 58) |
| No fill installs data older than its core's last acquire | `kd_l1d_fill` at the L1, `kd_epoch_fresh` at the slice | unbounded at both, by 2-induction |
| Same-address order per source | `kd_xbar_order` and `kd_slice_order`, whole slice | 10 cycles in the crossbar, 26 cycles in the slice with free requests, and the two-request scenario past its longest trace (44 cycles) |
| Every release completes within a stated depth | `kd_release_bound`, `kd_journal_bound` and `kd_answer_bound` | 16 cycles for a release into an idle slice, checked to 26 cycles. The answers of a pass reach `rsp_valid_o` within 2 `CORES` + 1 cycles of its end, unbounded in the formal and the full build (`kd_answer_bound`). Under traffic the slice meets the journal contract to 30 cycles (task `contract`), and under it the journal serves every open release and ends every pass within 238 cycles of its start, unbounded (tasks `serve` and `induct`). A release that has reached `kd_journal` is therefore answered within 483 cycles while the contract holds (Kaduna-L2 Formal Proofs, section 3.1). The contract is checked on the slice to 30 cycles only, and the wait before `kd_journal` is not proved, so no bound from the slice input under traffic is proved |

The following synthesis results are for the slow corner before placement,
after pre-placement buffering, against the 1,876 ps clock. They were measured
before the system acquire change and the `kd_l1d` register files.

| Design | Cells | Macros | Worst setup slack | Make target |
|--------|-------|--------|-------------------|-------------|
| `kd_xbar` | 605,021 | 0 | +625 ps | `make synth SYN_DESIGN=kd_xbar` |
| `kd_core_group` (one `kd_scope` and `kd_l1d`) | 92,533 | 2 | +537 ps | `make synth SYN_DESIGN=kd_core_group` |
| `kd_l2slice` | 464,825 | 186 | +424 ps | `make synth SYN_DESIGN=kd_l2slice` |
| `kd_top`, `KD_CFG_FORMAL` build, hierarchy kept | 710,025 | 28 | +152 ps | `make synth-hier` with `SYN_DEFINES=KD_CFG_FORMAL` |

The full-size `kd_top` is synthesized hierarchically by `make synth-hier`
(`make synth` runs it for `kd_top`). Each unit is synthesized once and
buffered, with `kd_l1d` and `kd_scope` once per core because their netlists
differ by core index. The slice and top shells are synthesized with their
units as black boxes, and OpenSTA links every netlist and times the whole
top, wiring between units included, at the slow corner with ideal clocks.
The following table gives the linked results, measured before the `kd_l1d`
register files and the `kd_axi` and `kd_evict` timing changes.

| Design | Cells | Macros | Area | Worst setup slack | Make target |
|--------|-------|--------|------|-------------------|-------------|
| `kd_top`, full build, units linked | 3,297,927 | 760 | 1,345,460 um2 | -159.8 ps | `make synth-hier` |
| `kd_l2slice`, full build, units linked | 510,555 | 186 | 282,222 um2 | -159.8 ps | `make synth-hier SYNH_TOP=kd_l2slice` |

The slice has been linked again on the pipeline that never stalls. The
following table gives each unit synthesized alone against the generic port
budgets of the synthesis constraints, and the linked slice, whose slack
counts the wiring between its units.

| Design | Cells | Macros | Worst setup slack | Run time | Make target |
|--------|-------|--------|-------------------|----------|-------------|
| `kd_mshr` | 247,548 | 30 | -39.0 ps | 33 min | `make synth-hier SYNH_UNITS=kd_mshr SYNH_STEPS=units` |
| `kd_l2tag` | 33,198 | 36 | +22.5 ps | 4 min | `make synth-hier SYNH_UNITS=kd_l2tag SYNH_STEPS=units` |
| `kd_l2data` | 94,365 | 96 | +443.3 ps | 8 min | `make synth-hier SYNH_UNITS=kd_l2data SYNH_STEPS=units` |
| `kd_evict` | 52,986 | 12 | +37.2 ps | 11 min | `make synth-hier SYNH_UNITS=kd_evict SYNH_STEPS=units` |
| `kd_axi` | 15,941 | 4 | +691.2 ps | 2 min | `make synth-hier SYNH_UNITS=kd_axi SYNH_STEPS=units` |
| `kd_journal` | 4,904 | 8 | +571.4 ps | 1 min | `make synth-hier SYNH_UNITS=kd_journal SYNH_STEPS=units` |
| `kd_epoch` | 3,544 | 0 | +635.2 ps | 1 min | `make synth-hier SYNH_UNITS=kd_epoch SYNH_STEPS=units` |
| `kd_l2slice`, full build, units linked (284,412 um2) | 525,699 | 198 | -137.1 ps | 65 min with its units, 2.0 GB | `make synth-hier SYNH_TOP=kd_l2slice` |

The path of the earlier miss, from the far response queue of `kd_mshr`
through P0 of `kd_l2tag` to `kd_journal`, is not among the 20 worst
endpoints. The worst 20 endpoints now all start at `pick_id_q` of `kd_mshr`,
which selects the line of the picked entry (`check_addr_o`), and end at
`entry_q` of `kd_mshr` (-137.1 to -119.1 ps, 48 cells). The path spends
about 520 ps in 15 buffers on the fanout of the entry index, 240 ps in the
48-way select, 270 ps in 8 buffers that spread the line across `kd_evict`,
300 ps in its compare, and 550 ps back in `kd_mshr` on `check_hit_i` before
the entry update. All 374 failing endpoints of the slice are flops of
`kd_mshr` (371 in `entry_q`, 3 in `current_o`, the latter at -15.2 ps or
better), and the total negative slack is -25,882 ps.

Since that run, the line of the picked entry is selected by the registered
one-hot grant of the MSHR arbiter through an AND-OR tree, so it no longer
passes the decode and fanout of the entry index. The following table gives
the slice linked again on this release, with `kd_l2tag`, `kd_axi`,
`kd_evict`, `kd_mshr` and the slice shell synthesized afresh and the other
units' netlists of the run above.

| Design | Cells | Macros | Worst setup slack | Run time | Make target |
|--------|-------|--------|-------------------|----------|-------------|
| `kd_mshr` | 252,112 | 30 | -36.5 ps | 18 min | `make synth-hier SYNH_UNITS=kd_mshr SYNH_STEPS=units` |
| `kd_l2tag` | 33,563 | 36 | +11.3 ps | 6 min | `make synth-hier SYNH_UNITS=kd_l2tag SYNH_STEPS=units` |
| `kd_evict` | 63,280 | 12 | +99.2 ps | 16 min | `make synth-hier SYNH_UNITS=kd_evict SYNH_STEPS=units` |
| `kd_axi` | 15,696 | 4 | +738.6 ps | 2 min | `make synth-hier SYNH_UNITS=kd_axi SYNH_STEPS=units` |
| `kd_l2slice`, full build, units linked (286,207 um2) | 540,732 | 198 | +287.1 ps | 45 min with the five units | `make synth-hier SYNH_TOP=kd_l2slice` |

The linked slice now has no failing path. Its worst paths start at
`pick_grant_q` of `kd_mshr`, pass the `kd_evict` check and end at `entry_q`
(+287.1 ps, 38 levels), followed by paths from `mshr_cmd_o` of `kd_l2tag`
into `entry_q` (+294.1 ps). `kd_mshr` alone misses the generic port budgets
of the unit synthesis by 36.5 ps, which the linked timing with real
neighbours does not show.

The ingress and the response queue of the slice top have since moved into
units of their own, `kd_l2ingress` and `kd_l2rspq`, which the slice shell
instances beside the others. The following table gives both synthesized
alone in the full build against the generic port budgets. The slice has not
been linked again since.

| Design | Cells | Macros | Worst setup slack | Run time | Make target |
|--------|-------|--------|-------------------|----------|-------------|
| `kd_l2ingress` | 72,386 | 0 | +601.2 ps | 9 min | `make synth-hier SYNH_UNITS=kd_l2ingress SYNH_STEPS=units` |
| `kd_l2rspq` | 5,337 | 12 | +476.8 ps | 3 min | `make synth-hier SYNH_UNITS=kd_l2rspq SYNH_STEPS=units` |

In that run the worst path of `kd_l2ingress` ran from its head pointer to
`pass_amo_bad_o`, and that of `kd_l2rspq` from `data_rsp_valid_i` to
`acq_ack_ready_o`. In the reduced build `kd_l2rspq` has 4,971 cells and 12
macros.

The request payloads of `kd_l2ingress` and of the crossbar input buffers
(`kd_xbar_inbuf`) have since moved from flops into register files (Kaduna-L2
Specification, sections 4 and 5.3), and `kd_l2ingress` is now laid out as one
block instead of three. The following table compares both designs, each
synthesized flat in the full build with `make synth` against the generic port
budgets. Cells are counted before buffering, and the area is that of
synthesis, macros included. One request-side and one response-side input
buffer were synthesized alone, each instanced with its package types in a
wrapper that `syn/measure` holds.

| Design | Cells, flops | Cells, register files | Macros | Area, flops | Area, register files | Worst setup slack, register files | Make target |
|--------|--------------|-----------------------|--------|-------------|----------------------|-----------------------------------|-------------|
| `kd_l2ingress` | 66,588 | 5,234 | 15 | 8,878.5 um2 | 1,898.9 um2 | +833.8 ps | `make synth SYN_DESIGN=kd_l2ingress` |
| `kd_xbar_inbuf`, request side (8 x 711 bits) | 31,658 | 844 | 16 | 4,379.8 um2 | 1,436.1 um2 | +724.6 ps | `make synth SYN_DESIGN=kd_inbuf_measure_req SYN_EXTRA_FILES=syn/measure/kd_inbuf_measure_req.sv` |
| `kd_xbar_inbuf`, response side (8 x 544 bits) | 24,861 | 1,627 | 12 | 3,406.8 um2 | 1,211.6 um2 | +724.6 ps | `make synth SYN_DESIGN=kd_inbuf_measure_rsp SYN_EXTRA_FILES=syn/measure/kd_inbuf_measure_rsp.sv` |
| `kd_xbar` | not run | 100,975 | 176 | not run | 26,328.1 um2 | +377.8 ps | `make synth SYN_DESIGN=kd_xbar` |

Every macro is a `fakeregfile_32x46`, of which a store of 8 or 16 rows uses
a quarter or a half. The worst path of `kd_l2ingress` now runs from
`core_ready_i` to the read enable of the register file. The worst path of
`kd_xbar` runs from an output credit counter of the response switch through
both allocation passes to the read enable of an input buffer register file,
with 7 ps less slack than the same path to the free slots of that buffer.
The flat `kd_xbar` with flops was not synthesized again. Its row in the
following table is of the design with flops, from `make synth-hier`, and is
not directly comparable.

The whole full-size top has been linked again on this release, with every
unit synthesized afresh, before the ingress and the response queue moved
out of the slice shell (the move was proved equivalent, see the random test
of every operation above). The following table gives the units and the
linked top. The unit areas are those of synthesis, macros included, before
buffering. The unit slacks are against the generic port budgets of the
synthesis constraints, and the run times were measured with three streams
and two layouts sharing the machine.

| Design | Cells | Macros | Area (um2) | Worst setup slack | Run time | Make target |
|--------|-------|--------|------------|-------------------|----------|-------------|
| `kd_xbar` | 457,527 | 0 | 57,278 | +433.6 ps | 59 min | `make synth-hier SYNH_UNITS=kd_xbar SYNH_STEPS=units` |
| `kd_mshr` | 252,112 | 30 | 36,833 | -36.5 ps | 58 min | `make synth-hier SYNH_UNITS=kd_mshr SYNH_STEPS=units` |
| `kd_l2data` | 94,365 | 96 | 206,510 | +443.3 ps | 14 min | `make synth-hier SYNH_UNITS=kd_l2data SYNH_STEPS=units` |
| `kd_evict` | 63,280 | 12 | 8,868 | +99.2 ps | 16 min | `make synth-hier SYNH_UNITS=kd_evict SYNH_STEPS=units` |
| `kd_l1d`, per core | 39,057 to 40,507 | 16 | 12,161 to 12,251 | +486.0 to +610.2 ps | 4 to 11 min | `make synth-hier SYNH_UNITS=kd_l1d_core0 SYNH_STEPS=units` |
| `kd_l2tag` | 33,563 | 36 | 14,027 | +11.3 ps | 9 min | `make synth-hier SYNH_UNITS=kd_l2tag SYNH_STEPS=units` |
| `kd_axi` | 15,696 | 4 | 3,168 | +738.6 ps | 3 min | `make synth-hier SYNH_UNITS=kd_axi SYNH_STEPS=units` |
| `kd_journal` | 4,904 | 8 | 2,754 | +571.4 ps | 2 min | `make synth-hier SYNH_UNITS=kd_journal SYNH_STEPS=units` |
| `kd_epoch` | 3,544 | 0 | 347 | +635.2 ps | 1 min | `make synth-hier SYNH_UNITS=kd_epoch SYNH_STEPS=units` |
| `kd_scope`, per core | 2,113 | 0 | 201 | +607.5 ps | 1 min | `make synth-hier SYNH_UNITS=kd_scope_core0 SYNH_STEPS=units` |
| `kd_top`, full build, units linked | 2,966,965 | 920 | 1,308,045 | +287.1 ps | 6 min and 10.5 GB for the link | `make synth-hier` |

`kd_mshr` was synthesized alone again after its target lists moved into
`kd_mshr_list` (Kaduna-L2 Specification, section 5.4.1). The following table
gives that run beside the row above. It was made before fills passed the
count register, which adds the register of one fill (about 550 bits), and
has not been repeated since. The top has not been linked again with it.

| Design | Cells | Macros | Area (um2) | Worst setup slack | Run time | Make target |
|--------|-------|--------|------------|-------------------|----------|-------------|
| `kd_mshr` with `kd_mshr_list` and `kd_far` | 191,057 | 30 | 30,957 | -111.0 ps | 12 min | `make synth-hier SYNH_UNITS=kd_mshr SYNH_STEPS=units` |

The 30 macros are still those of the payload RAM. Each of the eight target
store banks holds 48 rows of 37 bits, below the 4,096 bits from which
`kd_ram_1r1w` uses register-file macros, so the ASAP7 wrapper keeps the
14,208 target bits in flops as before, and the saving is in the entry
selects that are gone. The worst paths now run from `lookup_addr_i` to
`lookup_locked_o` (-111.0 to -85.1 ps over the ten worst), the set compare
of the P1 lookup, which this change did not touch and which was not among
the worst paths of the run above.

The linked top has no failing path. Its worst paths are those of the linked
slice above, from `pick_grant_q` of `kd_mshr` through the `kd_evict` check
to `entry_q` (+287.1 ps, 38 levels, the same in all four slices). The first
link of this run missed by 54.3 ps from `PADDR` to `PRDATA` through the read
select of `kd_csr`, a path through the whole top from one APB port to
another. The register block now takes a read in the cycle before the
transfer ends, so `PRDATA` leaves a flop (Kaduna-L2 Interface Specification,
section 9.1), and the second link, with `kd_top` synthesized again, has no
APB path among its 20 worst endpoints.

The layout runs the reduced build (one L1 and one 64 KiB slice) unit by unit
through the OpenROAD flow for ASAP7, each unit with its own configuration and
port budget in `syn/pnr`. `kd_mshr` is laid out at 8 of its 48 entries and
`kd_evict` at 16 of its 32 (Kaduna-L2 Specification, section 1.1). The port
delays are given against a virtual clock whose latency is the block's own
clock insertion delay (Kaduna-L2 Specification, section 1.3). A block SDC
carries the insertion delays measured on its clock tree, by `make pnr-clock`
or on a routed layout, and a block never measured takes 140 ps at WC and
75 ps at BC.
`make pnr` first runs `scripts/syn_budget_check.py`, which compares the
class of every unit input in `kd_l2slice` and `kd_core_group` with the class
of every unit output that drives it, directly, through a member or bit
select, a concatenation or a gate of the top, or through a signal assigned
in the top. It fails where the receiver takes a signal before the sender's
split point plus the wire, with an ext output counted as driven at 70 % of
the cycle and an ext input as arriving at 30 %, and on any connection that it
cannot map to unit outputs. Constants, ports of the two tops, and the flops
and credit counter of the slice top are not compared (Kaduna-L2
Specification, section 1.3). The following blocks have been laid out. The
figures are from the routed design at the WC and BC corners. Area is the
standard-cell and macro area, run time and peak memory are those of the whole
flow run, and the clock insertion delay runs from the earliest to the latest
clock sink, with the spread between them in parentheses.
`make pnr-report` prints the same figures for every block and fails on a
block that lacks one of them.

| Block | Cells | Macros | Area | WC setup / hold | BC setup / hold | DRC | Clock insertion WC / BC (spread) | Run time | Peak memory | Make target |
|-------|-------|--------|------|-----------------|-----------------|-----|-------------------------|----------|-------------|-------------|
| `kd_scope` | 1,239 | 0 | 133.5 um2 (die 4,777.6 um2) | +140.4 / +1.9 ps | +218.8 / +1.9 ps | 0 | 95.2 to 110.4 (15.2) / 54.5 to 65.1 (10.6) ps | 11 min | 3.5 GB | `make pnr PNR_BLOCKS=kd_scope` |
| `kd_journal` | 2,442 | 8 | 2,564.5 um2 (die 6,900.0 um2) | +64.0 / +53.8 ps | +178.0 / +3.3 ps | 0 | 129.6 to 177.8 (48.1) / 73.5 to 116.6 (43.1) ps | 25 min | 4.4 GB | `make pnr PNR_BLOCKS=kd_journal` |
| `kd_epoch` | 512 | 0 | 63.3 um2 (die 4,129.3 um2) | +83.7 / +32.8 ps | +252.8 / +22.5 ps | 0 | 67.0 to 78.6 (11.7) / 38.9 to 42.8 (3.9) ps | 12 min | 1.7 GB | `make pnr PNR_BLOCKS=kd_epoch` |
| `kd_axi` | 18,471 | 4 | 3,567.0 um2 (die 8,327.7 um2) | +39.8 / +80.5 ps | +303.6 / +8.5 ps | 0 | 178.3 to 240.2 (61.9) / 108.0 to 174.1 (66.2) ps | 32 min | 6.7 GB | `make pnr PNR_BLOCKS=kd_axi` |
| `kd_l2ingress` | 6,304 | 15 | 2,291.8 um2 (die 9,079.4 um2) | +7.0 / +70.9 ps | +187.9 / +43.5 ps | 0 | 131.6 to 229.8 (98.2) / 76.8 to 130.3 (53.5) ps | 23 min | 4.7 GB | `make pnr PNR_BLOCKS=kd_l2ingress` |
| `kd_l2rspq` | 4,755 | 12 | 1,832.7 um2 (die 4,592.8 um2) | +33.1 / +94.0 ps | +177.3 / +35.5 ps | 0 | 113.8 to 188.2 (74.4) / 65.7 to 107.7 (42.0) ps | 17 min | 2.9 GB | `make pnr PNR_BLOCKS=kd_l2rspq` |

`make gates` found every control output known after reset in each of these
netlists, started from unknown state in Icarus.

The SDCs give both minimum port delays against the virtual clock, lowered by
the difference between the block's slow-corner and fast-corner insertion
delays, and no hold repair runs on them. Before the timing repair of
clock-tree synthesis, `syn/pnr/cts_reference.tcl` gives both minimum delays
against the clock pin of the sink whose distance from midway between the
earliest and latest sink differs least between the corners, with that
distance taken off, and sign-off does the same on the routed tree (Kaduna-L2
Specification, section 1.3). Each corner is then timed against a neighbour
at its own latency. The earlier form, the lowered delays at both corners,
asked the slow corner for the whole gap in extra hold delay, and on
`kd_l2tag` that made hold repair stop at the flow's buffer limit.

`kd_scope`, `kd_journal`, `kd_axi`, `kd_l2rspq` and `kd_l2ingress` were
laid out on the current RTL with the earlier form, and their hold figures in
the table are from `make pnr-signoff` on the same routed databases with the
midway sink. Their SDCs carry the insertion delays that `make pnr-clock`
measured before the layout (`kd_scope`, `kd_journal`, `kd_l2ingress`) or
those of the routed trees of the layout before (`kd_axi`, `kd_l2rspq`).
`kd_epoch` was laid out again with the midway sink on a die of 64.26 um,
because the pin placer found places for only 2,462 of its 2,480 pins on the
die of 62.10 um. None of the six was laid out with the setup repair margin
of 20 ps that `syn/pnr/common.mk` now sets for every block. `kd_scope` is repaired to a hold margin of
5 ps, because its 700-bit core request passes to the L1 on wires and the
margin of 20 ps would buffer every bit.

The ASAP7 register files and RAMs hold every input 50 ps past their clock
edge at both corners (their Liberty files), so a path into a macro pin needs
that much delay after the macro's clock. With the fast-corner input arrival,
the write data of the ingress payload and of the response queue, which come
from input ports, needed hold buffers on 686 and 648 bits, and hold repair
stopped at the flow's buffer limit (20 % of the instances). The RAM wrapper
therefore takes an optional falling-edge write clock for a register file
whose write inputs settle in the first half of the cycle, and those two
instances use it. The single-port RAMs have one clock and no such choice.

The clock trees of the blocks with macros were deeper and wider than the
logic of those blocks explains. The flow builds one tree for the macro clock
pins and one for the flops, and balances the two at their roots. `make
pnr-clock PNR_BLOCK=<block>` runs a block to clock-tree synthesis with the
timing repair skipped and reports the clock arrival at every sink at WC and
BC, split into flops and macros, with the number of clock buffers in front of
each sink. On `kd_l2data` with the earlier settings the flops were clocked at
573 to 648 ps at WC through nine buffers and the twelve macros at 555 to 837
ps, and three causes were found:

- The pin placer put `clk_i` on the top edge 39 um from a corner. The clock
  then spent about 250 ps in two buffers and the long wire to the root of the
  flop tree.
- The macro tree clusters up to four macro pins on one leaf buffer within a
  diameter of 168 um. One leaf buffer drove four macros through 136 fF of
  wire and pins, and the last of them received the clock about 330 ps after
  the buffer with a slew of about 780 ps. The spread of the block was almost
  entirely in its macros, because the flops alone spread over 74 ps.
- The die was sized at the default utilization of 40 %, though the macros
  are 82 % of the cell area. It came to 278 um, and the macro placer put the
  macros on its edges, so the macro tree spanned the whole die.

The clock pin data of the macros plays no part. The fakeram and
fakeregfile libraries give each clock pin 25 fF and no internal clock
latency. `clk_i` is now placed at the middle of the bottom edge and the macro
clusters are limited to 40 um for every block (`syn/pnr/common.mk`), and
`kd_l2data` is sized at 60 %. The following table gives the trees measured
on the same synthesized netlist of each block. The `kd_l2tag` and `kd_mshr`
rows were measured with `make pnr-clock`. The `kd_l2data` rows were measured
with the same script on runs whose settings were given to the flow directly,
and the second, fourth and fifth of them rebuilt only the clock tree on the
placement of the row above. The buffer counts give the depth of the flop and
the macro tree.

| Block | Settings | Die | Flops at WC | Macros at WC | Insertion WC (spread) | Insertion BC (spread) | Buffers, flop / macro |
|-------|----------|-----|-------------|--------------|-----------------------|-----------------------|-----------------------|
| `kd_l2data` | earlier settings | 278 um | 573.3 to 647.5 ps | 554.9 to 836.5 ps | 554.9 to 836.5 (281.6) ps | 394.4 to 690.7 (296.3) ps | 9 / 5 |
| `kd_l2data` | macro clusters of 40 um only, same placement | 278 um | 570.5 to 644.7 ps | 497.9 to 668.6 ps | 497.9 to 668.6 (170.7) ps | 364.8 to 497.9 (133.1) ps | 9 / 6 to 7 |
| `kd_l2data` | clock pin, macro clusters of 40 um and 60 % | 227 um | 410.5 to 479.8 ps | 314.0 to 540.8 ps | 314.0 to 540.8 (226.8) ps | 231.5 to 405.6 (174.1) ps | 8 / 4 to 6 |
| `kd_l2data` | as above with macro clusters of 20 um | 227 um | 423.0 to 492.3 ps | 281.0 to 724.0 ps | 281.0 to 724.0 (443.0) ps | 212.0 to 547.7 (335.7) ps | 8 / 3 to 5 |
| `kd_l2data` | as above with clock buffers every 40 um | 227 um | 414.0 to 474.3 ps | 238.3 to 671.4 ps | 238.3 to 671.4 (433.1) ps | 185.7 to 519.8 (334.1) ps | 7 / 2 to 4 |
| `kd_l2tag` | earlier settings, from the earlier measurement | 190 um | not recorded | not recorded | 425.5 to 561.5 (136.0) ps | 269.1 to 407.3 (138.2) ps | not recorded |
| `kd_l2tag` | clock pin and macro clusters of 40 um | 190 um | 377.3 to 472.0 ps | 334.3 to 393.2 ps | 334.3 to 472.0 (137.7) ps | 224.1 to 334.6 (110.5) ps | 7 / 6 |
| `kd_mshr`, 8 entries | earlier settings, from the earlier measurement | 148 um | not recorded | not recorded | 345.9 to 449.3 (103.4) ps | 238.6 to 310.6 (72.0) ps | not recorded |
| `kd_mshr`, 8 entries | clock pin and macro clusters of 40 um | 148 um | 332.2 to 381.2 ps | 287.0 to 343.6 ps | 287.0 to 381.2 (94.2) ps | 194.2 to 253.3 (59.1) ps | 7 / 5 |

With the three changes the flops of `kd_l2data` are clocked about 165 ps
earlier and its latest sink 296 ps earlier at WC, but the macros still spread
over 227 ps. The H-tree of the flow stops dividing once a region holds fewer
than 15 sinks, so the eight macro clusters hang from a single level, and the
buffers that the repair of long clock wires adds afterwards are not balanced.
That limit is not a variable of the flow. Smaller macro clusters and clock
buffers every 40 um both made the macro spread worse, as the last two
`kd_l2data` rows show, and are not used.

The die of `kd_l2tag` is set by its 7,533 pins and stays at 190 um, though
its cells after synthesis take 6,106 um2 (17 % of it). There the changes move
the whole tree about 90 ps earlier at WC, and its spread is now mostly in the
flops (95 ps). The tree of `kd_mshr` moves about 60 ps earlier and spreads
over 94 ps at WC. `kd_l2tag` now has 8,646 pins and a die of 211.68 um, on
which its tree has not been measured.

Timed against the new SDCs before the timing repair of clock-tree synthesis,
the `kd_l2data` tree of the third row has -447.2 ps of WC setup on `rsp_o`
and -55.4 ps of BC hold on the write data of a data macro, whose clock pin is
among the latest sinks. The new `kd_l2tag` tree has -125.0 ps of WC setup on
`p1_op_q`, -95.8 ps on `stamp_o` and -39.0 ps of BC hold. The new `kd_mshr`
tree has -266.3 ps of WC setup and -36.0 ps of BC setup on `info_o`, and
+38.1 ps of BC hold. No layout with the timing repair has been run, so it is
not known whether these blocks now pass clock-tree synthesis.

The reset check simulates one unit netlist with the ASAP7 cell models and the
macro models of `dv/macros`. Every flop and macro word starts unknown.
Apart from the clock and reset, the 1-bit inputs are held low and the
configuration inputs (`slice_id_i`,
`journal_limit_i`, `journal_watermark_i`) at zero, while every other input
stays unknown. Reset is released after four cycles, and the control outputs
are sampled at every falling clock edge of the next 300 cycles. A control
output is a 1-bit output whose name ends in `valid_o`, `ready_o`, `credit_o`,
`hit_o`, `busy_o`, `done_o`, `stall_o`, `clear_o`, `current_o`, `urgent_o`,
`replay_o`, `pass_o`, `take_o`, `hold_o`, `park_o`, `advance_o`, `miss_o` or
`stamp_o`, or one of the vectors `busy_o`, `free_o`, `current_o` and
`epoch_o`. Wider outputs are payloads and may stay unknown.

The following table gives the reset check of every unit of the reduced build
on its netlist after synthesis, measured with `make gates-synth`. No unit had
an unknown control output bit.

| Unit | Cells | Macros | Control outputs | Bits | Unknown bits |
|------|-------|--------|-----------------|------|--------------|
| `kd_scope` | 1,977 | 0 | 6 | 6 | 0 |
| `kd_l1d` with `kd_l1_mshr` | 89,729 | 2 | 8 | 8 | 0 |
| `kd_l2tag` with `kd_l2action` | 32,792 | 10 | 22 | 22 | 0 |
| `kd_l2data` with `kd_atomic` | 41,421 | 12 | 6 | 6 | 0 |
| `kd_mshr` with `kd_far` | 205,141 | 30 | 12 | 106 | 0 |
| `kd_evict` | 48,755 | 12 | 8 | 39 | 0 |
| `kd_journal` | 3,185 | 8 | 4 | 4 | 0 |
| `kd_epoch` | 2,426 | 0 | 9 | 12 | 0 |
| `kd_axi` | 14,973 | 4 | 9 | 9 | 0 |
| `kd_l2ingress` | 66,264 | 0 | 2 | 2 | 0 |
| `kd_l2rspq` | 4,971 | 12 | 4 | 4 | 0 |

The cell counts are of the synthesized netlist before buffering and
placement, so they differ from the layout figures. The `kd_l1d` row is of
the design before its register files, and the current `kd_l1d` has not had
the check. The Icarus run of
`kd_mshr` peaks at 2.5 GB.

`make gates-top` synthesizes each unit alone with its layout configuration,
or with its configuration in `syn/gates` where there is one, and runs one top-level test of the reduced build in Verilator with the unit
netlists in place of their RTL. The shells of `kd_core_group` and
`kd_l2slice`, `kd_xbar`, `kd_csr` and `kd_top` stay RTL, and the macros are
simulated with the models of `dv/macros`. The flops are simulated with the
models of `dv/cells` in place of the platform models, whose sequential UDPs
Verilator updates at once on the clock edge. With them a flop fed by another
flop took the new value in the same cycle. A generated wrapper gives each
netlist the ports of its RTL module and stops the build when a parameter or
port width differs from the synthesized one. The netlists carry no
assertions, so the testbench checks and the reference model decide the
result. The epoch freshness checker reads signals inside `kd_l2tag` and
`kd_epoch` and is left out of this build, while the other slice checkers
watch the slice ports and stay in. `GATES_TOP_UNITS` selects the units run
as netlists and `GATES_TOP_TEST` the test, by default `reduced_allops_short`
(one kernel of 400 requests of every kind, with system releases and
acquires, host writes, commands and injected errors). The AXI memory of the
testbench reads no signal inside `kd_mshr` or `kd_evict`, so every unit can
run as a netlist, and by default every unit but `kd_mshr` does. The layout
of `kd_mshr` keeps 8 of its 48 entries and that of `kd_evict` 16 of its 32,
and the wrapper rejects those netlists for their narrower ids, so
`syn/gates/kd_mshr.mk` and `syn/gates/kd_evict.mk` synthesize them at the
sizes of the reduced build. An empty `GATES_TOP_UNITS` runs the RTL alone
on the ASAP7 RAM wrappers, which separates a RAM fault from a netlist
fault. `GATES_TOP_COMPARE=1` also runs the RTL of each unit beside
its netlist on the same inputs and prints each output that differs at a
falling clock edge, at most eight times per output. Payloads may differ
where the RTL leaves them undefined, so the comparison guides a search and
does not decide the result.

The following table gives the runs of `make gates-top` on this release. The
build time and peak memory are those of the Verilator build as the test
runner reports them, with two compile jobs under `nice` on the shared
machine. Synthesis of the six units of the second row took about 5 minutes
before it, and the whole target took 12 minutes 55 seconds. The units of the
third row were the default before `kd_l2ingress` and `kd_l2rspq` were added
to it. The fourth row ran while the testbench still read signals inside
`kd_evict`, and the rows below it ran on this tree, with the testbench
watching the ports alone. Their synthesis took about 15 minutes for the ten
units with `kd_mshr` at 8 entries, and 19 minutes for `kd_mshr` at 48.

| `GATES_TOP_UNITS` | Netlist cells | Build | Peak memory | `reduced_allops_short` |
|-------------------|---------------|-------|-------------|------------------------|
| empty | none | 257 s | 3.4 GiB | passes in 4,472 cycles |
| `kd_scope kd_l2tag kd_l2data kd_journal kd_epoch kd_axi` | 89,289 | 470 s | 3.4 GiB | passes in 4,472 cycles |
| the six units and `kd_l1d` | 125,442 | 768 s | 3.4 GiB | passes in 4,472 cycles |
| the six units and `kd_evict` | 147,487 | stops at elaboration after 16 s | 1.4 GiB | not run |
| the six units, `kd_l1d`, `kd_evict` and `kd_mshr` at 8 entries | 233,418 | stops at elaboration after 133 s on the port widths of `kd_mshr` | 2.1 GiB | not run |
| every unit but `kd_mshr` | 254,875 | 3,905 s | 4.5 GiB | passes in 4,482 cycles |
| every unit, `kd_mshr` at 48 entries | 477,329 | not run | not run | not run |

The three netlist runs print the same log as the RTL run apart from run
times. With `GATES_TOP_COMPARE=1` the six units differed from their RTL
after reset in no valid or ready output, only in payloads (`fill_o` of
`kd_axi` and `maint_op_o` of `kd_journal` from cycle 11, `wb_o` and
`mask_o` of `kd_l2data` from cycle 98, `scan_ways_o` of `kd_l2tag` from
cycle 198), and the test passed again in 4,472 cycles after a build of
519 s. The build of the third row also passed the reduced seeds sweep0 to
sweep7 of `scripts/sweep.py` (3,000 requests each, 65,090 to 70,569 cycles,
with 4 or 5 epoch wraps each).

The build of every unit but `kd_mshr` printed the same log for
`reduced_allops_short` as the RTL of the reduced build on this tree, apart
from run times. It also passed the reduced seeds sweep0 to sweep7, run on its
binary with the plusargs of `scripts/sweep.py` at about 100 s each, and each
log equals that of the RTL sweep of the same seed apart from run times. The
following table gives these seeds.

| Seeds | Cycles | Epoch wraps | Reads that met a write | Bytes returned new |
|-------|--------|-------------|------------------------|--------------------|
| sweep0 to sweep7 | 64,607 to 71,392 | 4 or 5 each | 376, 37 to 66 per seed | 5,900 of 11,755 |

The following table gives the steps of one `bash .ci/run` on a clean clone
of this release with an empty HOME and compiler cache, on the eight-core
machine. A detailed routing run of two threads ran beside it for its first
16 minutes, until the machine killed that run for memory, so the wall and
step CPU figures are higher than on an idle machine. It ran on the tree
before the last commit, which changes only this document. Its tests passed
(496 tests and 1 known failure), and so did coverage (2,785 of 2,786 lines
and 1,021 of 1,022 branches after the exclusions, 150 of 150 cover points),
the mutants (39 killed, 5 proved equivalent) and the 17 proofs.

| Step | Wall | CPU |
|------|------|-----|
| `lint` | 51 s | 51 s |
| `elab` | 138 s | 138 s |
| `test` (496 tests and 1 known failure) | 955 s | 4,732 s |
| `coverage` | 3 s | 3 s |
| `mutants` | 877 s | 2,615 s |
| `formal`, beside the steps above | 743 s | 1,771 s |
| Total | 2,024 s | 9,310 s |

The step figures add up the CPU time that each step reports. The whole run,
measured by `/usr/bin/time` around `bash .ci/run`, took 7,543 CPU seconds
(126 minutes), which on a two-core machine is about 63 minutes of the 120
allowed.

## Known issues

Design faults found and not yet fixed: none. The RAM read fault of the last
release (the slice relied on register-file read data that the macros do not
hold) is fixed, and the behavioral RAM model now returns unknown data where the
macros do (Kaduna-L2 Specification, section 1.2), so every RTL test would see a
new use of held data.

Layout and synthesis targets not met, and blocks not laid out:

- `kd_l1d` has not finished a layout. Its fifth layout (36,169 cells after
  synthesis, 32 macros, laid out whole, with the setup repair margin of
  20 ps) had -30.1 ps of WC setup on 73 endpoints (`xreq_o`) after the
  timing repair of clock-tree synthesis, with 2,549 hold buffers, and
  +12.1 ps of setup and +20.0 ps of hold after the repair of global routing,
  with 900 more hold buffers. Its detailed routing was not run, because
  detailed routing of `kd_l2data` held the memory of the machine at the
  time. The fourth layout, without the setup margin, had reached +7.3 ps and
  +17.0 ps at the same step, and its detailed routing was killed by the
  machine after 62 minutes at 16.7 GB. The three layouts before failed setup
  at clock-tree synthesis, by 231.3 ps on `xreq_o` against a virtual clock
  of 140 ps, by 390.9 ps before the registered crossbar boundary and by
  246.7 ps before the register files.
- `kd_evict` has not finished a layout at 16 of its 32 entries (33,148
  cells after synthesis, against 56,276 at 32). Its first layout at that
  size met setup and hold after clock-tree synthesis (+17.7 ps of setup,
  61 hold buffers) and after global routing (+22.9 ps of setup, +20.1 ps of
  hold). Detailed routing left 9,609 violations after its first pass (4,020
  of them end-of-line keep-outs on M2) and 1,403 after its second, and was
  killed by the machine in its third pass at 12.3 GB, when test builds ran
  beside it. A second layout at a utilization of 30 % and a placement
  density of 0.45 had -91.8 ps of WC setup on 614 endpoints (`wr_req_o`)
  after the timing repair of clock-tree synthesis, against the insertion
  delays of the smaller die in its SDC, and was stopped. Cut into three
  parts at 32 entries, part 0 had -148.8 ps of WC setup after the timing
  repair of clock-tree synthesis, worst at a cut port, and the budgets
  between the parts failed by up to 51.9 ps at BC.
- `kd_mshr` is laid out at 8 of its 48 entries (Kaduna-L2 Specification,
  section 1.1). Its third layout, the first of the design whose target lists
  left the entry view (45,244 cells after synthesis), had -71.9 ps of WC
  setup on 153 endpoints after the timing repair of clock-tree synthesis,
  worst into `u_list.refetch_q`, with hold repaired by 2,527 buffers. Global
  routing then stopped with 112 edges one track over, around the target
  payload register files where the command inputs cross their read data, at
  the default utilization of 40 %. With the overflow allowed, the
  incremental global routing after the repair did not finish in 75 minutes
  and was stopped. The first layout had failed at clock-tree synthesis by
  219.0 ps, and the second passed it with -155.5 ps on `info_o` and stopped
  at global routing with congestion. It has not been laid out with the
  setup repair margin of 20 ps.
- `kd_l2tag` has not finished a layout of the current RTL. The second layout
  of the follow-pair RTL (30,328 cells after synthesis, 10 macros, die of
  240.30 um), before the P0 grants were restructured, had -175.3 ps of WC
  setup on 1,600 endpoints after the timing repair of clock-tree synthesis,
  worst on `core_ready_o`, with hold repaired by 2,152 buffers. Global
  routing then stopped with 1,216 overflowing edges, 724 of them on M6,
  mostly 15 to 23 um from the left edge, whose 2,287 pins are on M4, at a
  mean usage of 24 %. The first layout of that RTL had stopped at the hold
  buffer limit with the earlier form of the minimum delays. The P0 grants
  are now formed for each value of their late terms and the P1 op register
  loads in every cycle. The flow's `place` target with
  `syn/pnr/kd_l2tag.mk` on that RTL, timed at WC with placement parasitics
  and the ideal clock, gave -257 ps and
  -12,680 ps in all on 307 endpoints, against -298 ps and -122,643 ps on the
  RTL before, worst on `scrub_ready_o` (the scrubber's set is formed from its
  address in P0) and on P1 op register bits, whose select reaches about 940
  flops across the die. The insertion delay in the SDC of `kd_l2tag`
  (403 ps WC) is 78 ps short of the midway sink of this tree (481.2 ps WC).
  It has not been laid out with the setup repair margin of 20 ps.
- `kd_l2data` has not finished a layout. Its fourth layout (41,421 cells
  after synthesis, 12 macros, with the setup repair margin of 20 ps) had
  -49.4 ps of WC setup on one endpoint (`wb_o[403]`) after the timing repair
  of clock-tree synthesis, with 2,306 hold buffers, and +2.4 ps of setup
  and +11.1 ps of hold after the repair of global routing, with 501 more.
  Detailed routing left 2,647 violations after its first pass (987
  end-of-line keep-out violations on M2, most of the rest spacing and
  shorts on M2 and M3), took 21.9 GB with three threads, and was stopped
  after two hours in its second pass, with 2,483 left, to free the machine.
  A plain `make pnr` of the earlier tree ran it to the end and failed
  sign-off with negative slack. The third layout had reached +2.7 ps and +19.8 ps
  after global routing, and the two before failed setup at clock-tree
  synthesis by 237.2 ps and 594.4 ps on `rsp_o`.
- Detailed routing of `kd_l1d` and `kd_l2data` takes 17 to 22 GB with
  three threads, so on a machine of 24 GB it must run alone, and `make pnr`
  runs the blocks one after another.
- `make pnr` fails on the blocks that are not clean or not run: `kd_l1d`,
  `kd_evict`, `kd_l2tag`, `kd_l2data` and `kd_mshr`.
- The paths from an input to an output that remain in each block, with
  their budgets, are listed in the Kaduna-L2 Specification, section 9.11.
  A budget is not a layout result, and the input and output buffers of the
  flow alone take about 100 ps of such a path at WC.
- `kd_mshr` alone misses the generic port budgets of the unit synthesis,
  by 111.0 ps with `kd_mshr_list` and by 36.5 ps before it. The linked
  full-size top, at +287.1 ps, was linked before `kd_mshr_list` and has not
  been linked again.
- `make gates-top` has not run `kd_mshr` as a netlist. The AXI memory of
  the testbench no longer reads signals inside `kd_mshr` or `kd_evict`, and
  the build with every other unit as a netlist passes. `kd_mshr` with the 48 entries of the reduced build
  synthesizes to 222,454 cells, and the build with every unit (477,329
  cells) was not started, because the build of 254,875 cells took 65
  minutes on the shared machine. `reduced_allops_short` runs with
  `+wraps=0`, so only the eight sweep seeds run beside it check epoch wraps
  on netlists.
- The AXI memory of the top-level testbench no longer sees when the slice
  decided a read, so a read issued behind a buffered write-back is caught
  only through the loads. A wrong fill is found only where a later load
  reads a byte that memory returned old while a newer store is in the load's
  floor, and memory returns the new value for about half the bytes. No
  planted fault has measured how often this catches a read issued too
  early. The mix test never has a read meet a write of its line.

Proofs short of the case they must cover:

- No slice proof is unbounded. abc pdr reached frames 10 to 18 in about 13
  minutes on each slice task without closing. With free requests the three
  slice proofs reach 26 to 32 cycles, where release and walk completion
  after a store are not reached, nor any write of the byte that
  `kd_dirty_once` tracks. Only the narrow scenarios reach them.
- A release bound is proved only for a release into an idle slice (16
  cycles, `kd_release_bound`). Under traffic the slice meets the journal
  contract (an op at the head of the offer queue is taken within
  `MAINT_WAIT` + `URGENT_WAIT` = 11 cycles, fixed scan and completion
  latencies, write-back entries retired within 8 cycles) only to 30 cycles,
  with four requests and prompt memory. `kd_journal_bound` proves, unbounded,
  that every open release is served and acknowledged under the contract
  and that a pass is idle again within 238 cycles of its start (20-induction
  at the formal size), which answers a release within 483 cycles of its
  arrival at `kd_journal`. That bound rests on the contract, which is not
  proved unbounded, and the wait of a release before it reaches
  `kd_journal` is not proved. The release bound of the Kaduna-L2
  Specification, section 5.7.1, is therefore not proved. The proved pass
  bound holds with prompt memory only. A gap of 16 cycles between two ops
  of a walk is reached (a way op behind the scan of its set), which the
  pass bound of the specification now counts as M + 5 cycles per op.
- `kd_epoch_fresh` assumes that a re-issued target works on its own way,
  which `InternalOnOwnWay_A` of `kd_l2tag` checks in simulation only.
- `kd_xbar_order` runs to 10 cycles in CI, and its 2-induction runs by hand.
  `kd_evict_once` (15 cycles) runs by hand.
- Same-address order is not proved for the response network, and the
  composition of the crossbar and slice order proofs is an argument.

Open points of the target store of `kd_mshr_list`:

- A fill now passes a count register, where its list is read, before the
  offer queue, which adds one cycle to every fill. The pipeline model of
  `make model` has not been run since.
- The store-read hazards (a join in the cycle of a fill's list read, a fill
  held in the count register) are checked by assertions and reached by the
  random slice tests, and have no directed test of their own.

Tests that fail or no longer reach their case:

- `top_flow_fill_reserve` (review row 25 at the top level) never offers a
  fill with fewer free response credits than its leading loads: at least 8
  stay free in the full build. Its streams send only slice loads and then
  only L1 hits before each list, and also load lines of the other
  three slices, but the L1 drains its response buffer whatever its core
  sends, and the core port has no ready. The slice tests
  `l2slice_fill_reserve` and `l2slice_fill_reserve_formal` reach the case,
  hold core requests behind the short fill and check its bound, and fail
  with the reservation removed.

Weaknesses found and not yet covered:

- The release bounds of the Kaduna-L2 Specification, section 5.7.1 (17,134
  cycles in the formal build, 912,388 in the full build) lie far above every
  measured release, so a test checked against them catches a hang but not a
  slow release. The slice release checker of the bring-up bench stops at
  4,032 cycles, below the stated bound of the formal build.
- Each rule of the maintenance wait was removed in a copy of the RTL outside
  the project, and its test failed there: without the credit reservation
  `l2slice_wb_credit_starve_formal` (release bound), without the urgent
  rule `l2slice_urgent_walk_formal` (maintenance wait of 35 cycles against
  11), and without the setless release `l2slice_release_behind_fills_formal`
  (the release refused at P0 while its set was busy).
  `l2slice_follow_sweep_formal` still passes without the D0 term of the
  write-back probe, although its followers now include the line that the
  older op evicts. A follower that misses then reads its line only after
  `kd_mshr` has checked `kd_evict`, which holds the write-back by then, so
  the read waits for it. The D0 term matters to the forward decision only.
- `top_release_under_stream` does not reach the starved drain. Seven cores
  fill the ways of eight sets of slice 0 with dirty lines and then stream
  partial stores that evict them while core 0 releases, and 54 write-backs
  leave the slice during each release, but the slice writes back only about
  one line every 4 to 5 cycles, which is below the rate at which its 32
  write-back credits return at 80 cycles of memory latency. The test
  therefore also passes on the design before the credit reservation (210
  cycles at most), and only the slice test of design review row 29 shows
  the fault. Why the top-level stream is that slow has not been traced.
- `kd_l2tag` has about 630 lines of logic, past the 600 at which a unit is
  split. Its P0 arbitration is the natural part to move into a unit of its
  own, which has not been done.
- Scrub ops are offered to P0 with a `set` field that differs from the set
  of their line address (2,760 ops in `l2slice_follow_sweep_formal`), while
  the Kaduna-L2 Specification, section 9.4, says that every offered op
  carries its set. The follow sweep takes the set from the address, and no
  two ops of one set issued closer than the rule allows.
- The follow sweep makes no far completion, because the bring-up bench has
  no far end, and no fill of the line of the older op, which cannot follow
  the listed ops within five cycles. In the formal build every bank holds one
  set, so the bank writer offered behind an urgent walk op is of its own set.
- `top_acq_guard_victims` has little margin. Its held acquires wait 265 to
  287 cycles against the 256 by which the top-level tests judge an acquire
  parked, because loading and storing its 128 lines uses most of the second
  scrub pass. With a slice in which no op may follow from P4 they wait 210
  to 261 cycles, and only 1 of 8 counts as held.
- The bench sees a maintenance op from its first offer, so the cycles in
  which a way op waits at the head of the journal's queue without a credit,
  which count toward `MAINT_WAIT`, are not measured.
- CI took 116 CPU minutes in its last whole run (see the CI table),
  against the 150 aimed at. The test step (3,545 s) is the largest. Most tests of `top_full` cannot move to `top_reduced`, because
  the reduced build has one core and one slice. Run there, 10 of its tests
  stop at once because they need two, four or eight cores, as do the two
  IRIW tests. The four other litmus tests never finish, because the
  testbench draws two distinct cores from one. `top_uc2`, `top_uc2_aligned`
  and `top_uc6_overflow_full` miss counts that need the full size, and
  `top_sys_atomic_counter`, `top_sys_atomic_host_counter`,
  `top_acquire_during_fill_targets` and `top_refetch_after_join` fail their
  checks with the other core of their case folded onto core 0 (not traced).
- The bank hold at P0 (design review row 23) has no cover point and no
  mutant row of its own. Removed from a copy of the RTL outside the project,
  16 of the 35 `l2slice_full` tests fail on `NoBankMeeting_A`, and 13 with
  that assertion and `NoReadUnderWrite_A` removed as well.
- Seven mutant rows are marked gone, because the text they change left its
  line. m014, m016 and m017 of `kd_evict` lost their lines when its
  allocation pipeline gained a stage, m025 of `kd_l2tag` when the PLRU bits
  moved into the tag RAM, m032 of `kd_axi` when the W beat moved onto a
  register, and m033 and m035 of `kd_epoch` when acquires came to park in
  the slice. Only m032 has a replacement (m049).
- The random test of every operation now fails the first read, write and far
  atomic of each kernel, so its named seeds no longer replay the scenarios
  in which they first failed. `formal_allops_sweep1_flush` no longer reaches
  the pruned atomic record of its fault, which `ref_model_atomics` keeps.
- `formal_far_atomic_twin_stores` passes with and without the reference
  model fix for a system atomic after two stores of one value, so only
  `reduced_allops_sweep37` shows that fix.
- The write-log fault of the reference model (a written value matching
  several stores) has no directed top-level test, because no cheap stimulus
  makes a slice write one core's store ahead of another core's earlier one.
  `ref_model_atomics` and two named seeds cover it.
- A fill in `kd_l1d` takes two cycles (a read of its set, then the write of
  the row), so a fill with one target holds the head of the response buffer
  for 3 cycles instead of 2 and holds the core off in its read cycle. No
  measured figure exercises L1 fills at full rate.
- `kd_evict` gained about 1,800 flops (a third write-queue place and a second
  allocation stage) in its timing changes. Its area has not been measured
  since.
- Until an atomic is answered, the reference model accepts for each of its
  bytes the operation applied to each legal old value, and any value past a
  chain of 4 unanswered atomics or 64 computations. Memory checks skip bytes
  that a later performed write has replaced.
- Under the write-back hold of a parked acquire, core requests with dirty
  victims are replayed for up to about 11 cycles per delayed advance.
- While a way op of a drain or walk waits at the head of the journal's
  offer queue, core requests with dirty victims are replayed, so a stream of
  evicting stores slows down for the length of a pass.
- The release bound of the Kaduna-L2 Specification, section 5.7.1, is built
  from its parts by hand. No test or proof drives a release to it. The
  release proof bounds a release into an idle slice only, and the bound
  composed from the journal proofs (Kaduna-L2 Formal Proofs, section 3.1)
  starts at `kd_journal` and rests on a contract checked to 30 cycles.
- The Murphi pipeline model still holds P0 while an older op of the set is
  in P1 to P4, and has not been rerun for the same-set follow, nor for the
  follow pairs two cycles apart.
- The top-level acquire tests judge a parked acquire by its latency, because
  the guard is not visible at the ports. The acquire bound they check allows
  256 cycles for the core, the crossbar and the ingress, which the
  specification does not bound.
- Store and atomic targets re-issued from an MSHR leave it at most one every
  three cycles per slice. No measured target depends on it.
- Some top-level tests hold a line's read or write response by raising the
  memory latency for a window rather than by a per-line hold.
- No slice-level test sends system acquires and releases together. The
  top-level `top_allops_*` tests do, with atomics at every scope, host writes,
  commands, threshold changes and injected errors.
- Coverage is merged per module across builds, so a line hit only in the
  formal build counts for the full one too.
- The error-log tests allow 4 cycles of register polling within the 8-cycle
  bound of the error log.
- Line coverage is 1 line and branch coverage 1 branch short of 100 %
  (the target is 90 %). No test sends an invalidate way op to a
  line that is clean and unlocked when the op reaches P4 (`kd_l2action`), a
  line written back between the scan and its way op. Earlier runs counted it
  only in extra evaluations of the combinational block within a cycle, which
  the restructured P0 of `kd_l2tag` no longer causes.
- No planted fault has shown that the follow sweep of the slice bench or
  `reduced_follow_pairs` catches a missing forward of the older op's victim
  line to its follower.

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
  line and a five-stage tag pipeline with replay
- 48 MSHRs per slice with ordered target lists, stores that allocate without a
  fetch, and fills merged under the dirty mask
- A 32-entry write-back and write-combining buffer per slice with partial-line
  writes under WSTRB and forwarding of fresh lines to reads
- Four 256-bit AXI4 master ports with out-of-order, interleaved read data
- A 1,024-entry dirty-line journal per slice that drives system releases,
  with an overflow tag walk, watermark drains, flush-all and invalidate-all
- A 4-bit slice epoch advanced by system acquires, a scrubber that retires
  stale lines in idle pipeline slots, and a wrap guard
- Workgroup- and device-scope atomics (add, and, or, xor, signed and
  unsigned min and max, exchange, compare-and-swap on 32- and 64-bit words)
  in a two-stage ALU in each slice, and system-scope atomics on the
  far-atomic channel
- APB4 registers for commands, journal thresholds, the error log and
  48-bit counters, described in `sw/kd_regs.h`

The ports and registers are specified in `doc/interface.rst`, the
microarchitecture in `doc/spec.rst` and the review of the architecture in
`doc/design_review.rst`. The protocol models are described in
`doc/model.rst`, the reference model in `doc/refmodel.rst` and the proofs in
`formal/README.md`.

## Build and test

The tests use Verilator 5.052, slang, Yosys with `read_slang` and Verible. The
full build is the default, and `KD_CFG_FORMAL` or `KD_CFG_REDUCED` selects a
smaller one. The test command is `make ci`.

| Target        | Runs                                                              |
|---------------|-------------------------------------------------------------------|
| `make ci`     | `lint`, `elab`, the mutants of `MUTANT_UNITS` and `test`, as in CI |
| `make lint`   | Verilator `-Wall` and slang on each shipped build, and Verible     |
| `make elab`   | Yosys reads the whole design and checks latches, loops and drivers |
| `make test`   | Self-checking unit and top-level tests on fixed seeds             |
| `make mutants`| Planted one-line faults from `dv/mutants.tsv`, each in a copy      |
| `make formal` | SymbiYosys proofs and mutant equivalence on the formal build (outside CI) |
| `make model`  | rumur models of the release and acquire protocol (outside CI)     |
| `make synth`  | ASAP7 synthesis and slow-corner timing before placement (outside CI) |

Builds compile their C++ at `-O1` unless their line in a test list gives
another level (`cxx=-O0`). When `ccache` is on the path, every build and
every mutant copy share one compiler cache in `build/ccache`, so the
Verilator runtime and the generated files that a mutant leaves unchanged are
compiled once.

Tests that are expected to fail are listed in `dv/known_failures.txt`. They
run in every `make test` and are counted apart from the passing and failing
ones.

## Measured results

The following figures were measured on the full build.

| Measurement | Target | Result | Make target |
|-------------|--------|--------|-------------|
| Use case 1: lines per cycle returned by the slices for L2-resident reads | at least 3.6 | 3.83 | `make test` (`top_uc1`) |
| Use case 2: read-data beats busy per port for streaming misses | at least 90 % | 100.0 % on every port | `make test` (`top_uc2`) |
| Use case 2 with the eight streams aligned on one set of every slice | at least 90 % | 90.3 % on the slowest port | `make test` (`top_uc2_aligned`) |
| Use case 3: cycles from acceptance to completion of a system release after 256 partial line writes | at most 400 | 281 | `make test` (`top_uc3_sparse_release`) |
| Use case 3: dirty bytes written exactly once, clean bytes never written | every byte | every byte | `make test` (`top_uc3_sparse_release`) |
| Use case 4: stale clean lines hit after a system acquire, GPU dirty bytes lost in the refill merge | none | none | `make test` (`top_uc4_host_rewrite`) |
| Use case 5: forbidden outcomes of the MP, SB and IRIW litmus tests, 300 iterations each | none | none | `make test` (`top_litmus_*`) |
| Use case 6: release through the tag walk after the journal overflows, byte-exact | passes | passes at a limit of 16 and of 1,024 | `make test` (`top_uc6_overflow_low`, `top_uc6_overflow_full`) |
| Crossbar requests accepted per slice port, uniform saturated traffic | at least 0.92 | 0.966 to 0.982 | `make test` (`xbar_throughput`) |
| Crossbar responses accepted per slice port, uniform saturated traffic | at least 0.92 | 0.994 to 0.996 | `make test` (`xbar_throughput`) |
| L1 hits accepted per cycle | 1 | 1 (2,000 in 2,000 cycles) | `make test` (`l1d_directed`) |
| Core ready after reset | at most 576 cycles | 516 cycles | `make test` (`top_reset`) |

The following synthesis results are for the slow corner before placement,
after pre-placement buffering, against the 1,876 ps clock.

| Design | Cells | Macros | Worst setup slack | Make target |
|--------|-------|--------|-------------------|-------------|
| `kd_xbar` | 605,021 | 0 | +625 ps | `make synth SYN_DESIGN=kd_xbar` |
| `kd_core_group` (one `kd_scope` and `kd_l1d`) | 92,533 | 2 | +537 ps | `make synth SYN_DESIGN=kd_core_group` |
| `kd_l2slice` | 464,825 | 186 | +424 ps | `make synth SYN_DESIGN=kd_l2slice` |

`make pnr` does not exist yet, so no layout has been run. The plan is that one
L1 and one slice reduced to 64 KiB (`KD_CFG_REDUCED`) go through layout unit
by unit.


## Known issues

Not built yet:

- `make pnr` and `make coverage`.
- `make synth` of the whole `kd_top` did not finish: its technology mapping
  was still running after 110 minutes and was stopped. The units in the table
  above were synthesized and timed separately.
- Every unit now runs at the top level, but CI does not yet run coverage or
  the proofs (`make formal` runs outside CI), and the mutants of `kd_epoch`
  (`m034`, `m035`, `m037`, `m038`) and `kd_journal` (`m042`, now pointed at
  `formal_release_bresp`) have not been run, so those two units are not in
  `MUTANT_UNITS`.

Targets missed and tests that fail:

- CI runs well past the ten minutes aimed at. A clean `.ci/run` took about
  29 minutes on eight cores, of which `make test` took about ten. Verilator inlines the testbench tasks into one timing
  coroutine of 15 to 70 MB of C++, which took more than 30 minutes per build
  at `-O1`, so those files are now compiled at `-O0` and the design at `-O1`.
  Even so, one compile takes up to 6 GB. A clean run with a mutant copy per
  core lost the builds of `m023` and `m026` to the out-of-memory killer, so
  they were reported as not built. Builds and mutant copies are now limited
  to one per 6 GB of memory, and that limit has not yet been through a whole
  clean run.

Weaknesses found and not yet covered:

- The `kd_evict_once` proof is bounded at 15 cycles. The fault that lets a
  second write of a line pass the first is caught within that bound by a
  direct property of the one-write-per-line rule, but deeper runs of the
  newest-value property did not finish. The unbounded `kd_xbar_order`
  induction takes up to six minutes, so `make formal` runs it as a 10-cycle
  bounded proof.
- The release bound (`kd_journal_bound`) is proved to 70 cycles against a
  stand-in pipeline and write-back buffer, whose assumptions are listed in
  `formal/README.md`. That a release is answered within 131 cycles follows
  from it and three invariants and is not proved directly. No proof of "no
  dirty byte is lost or written twice" covers the slice write-back path with
  releases. The property is checked in simulation by every release test.
- The epoch freshness proof (`kd_epoch_fresh`) covers `kd_l2tag` and
  `kd_epoch` with the MSHR and write-back state as free inputs and is bounded
  at 20 cycles. An unbounded run found a fault at step 38, which is fixed,
  and was then stopped undecided, so a return of that fault would not be
  caught by the bounded proof.
- Mutants `m002` (`kd_l1d`) and `m040` (`kd_journal`) are waived as
  equivalent by argument, which uses both waivers. Mutant `m008` of
  `kd_scope` is proved equivalent by `formal/run_equiv.sh`.
- After a write error at a slice, the next system release of every core at
  that slice completes with `err`, even when the failed write held none of
  its bytes (Kaduna-L2 Specification, section 7).
- The wrap guard admits about 16 system acquires per scrub pass. In use case
  4, 303 system acquires averaged 631 cycles each, and under traffic one
  acquire waited 554 cycles. A system acquire also waits while a dirty victim
  is between P3 and its write-back entry.
- `top_uc2_aligned` passes with little margin (90.3 % against 90 %). What
  still holds the ingress head in that test has not been analysed.
- A full outstanding-request counter in `kd_scope` holds every core request,
  fences included, because the core ready no longer looks at the request.
  The throughput cost has not been measured.
- Store and atomic targets re-issued from an MSHR leave it at most one every
  three cycles per slice. No measured target depends on it.
- Some top-level tests hold a line's read or write response by raising the
  memory latency for a window rather than by a per-line hold. Until an atomic
  is answered, the reference model accepts any value for its bytes. In the
  random release tests, the exactly-once check on written bytes is made only
  after the final flush, and before it the check is that no byte is written
  more often than it was stored.
- No slice-level test sends system acquires and releases together.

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

- Eight 16 KiB, 4-way write-through L1s with 16 MSHRs, one-cycle flash
  invalidate and epoch-tagged fills
- Workgroup, device and system scopes on loads, stores and atomics, with
  release, acquire and acquire-release fences
- Four 512 KiB, 16-way L2 slices with tree PLRU and a 64-bit dirty byte mask
  per line
- 48 MSHRs per slice with ordered target lists, stores that allocate without a
  fetch, and fills merged under the dirty mask
- Write-back and write-combining buffer with partial-line writes under WSTRB
  and forwarding to reads
- 1,024-entry dirty-line journal per slice for system releases, with a tag walk
  on overflow
- Per-slice epoch for system acquires, with a background scrubber
- 32- and 64-bit integer atomics in the slice, and system-scope atomics on a
  far-atomic channel
- Four 256-bit AXI4 master ports with out-of-order reads
- APB4 registers for flush-all, invalidate-all, journal thresholds, error log
  and counters, described in `sw/kd_regs.h`

The ports and registers are specified in `doc/interface.rst`, the
microarchitecture in `doc/spec.rst` and the review of the architecture in
`doc/design_review.rst`.

## Build and test

The tests use Verilator 5.052, slang, Yosys with `read_slang` and Verible. The
full build is the default, and `KD_CFG_FORMAL` or `KD_CFG_REDUCED` selects a
smaller one.

| Target      | Runs                                                              |
|-------------|-------------------------------------------------------------------|
| `make ci`   | `lint`, `elab` and `test`, as in continuous integration           |
| `make lint` | Verilator `-Wall` and slang on each shipped build                 |
| `make elab` | Yosys reads the whole design and checks latches, loops and drivers |
| `make test` | Self-checking unit and top-level tests on fixed seeds             |

## Measured results

Figures are added here together with the make target that measured them.

| Measurement | Target | Result | Make target |
|-------------|--------|--------|-------------|

## Known issues

- The journal and system release drains are not built yet.
- The slice epoch and the scrubber are not built yet.
- Atomics are not built yet.
- System release and acquire messages are not handled in the slice yet.
- The far-atomic channel is not built yet.
- The flush-all and invalidate-all commands of the registers are not built yet.
- The slice answers atomics and system fence messages with an error response
  and no state change, so atomics and system fences complete with `err` set.
- The far-atomic ports are driven idle (request valid low, response ready high).

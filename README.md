# Antipolo-LPM

Antipolo-LPM is a route and ACL lookup engine in SystemVerilog. It answers one lookup per cycle at a
fixed latency of 41 cycles, with a tree-bitmap route walk per VRF, ECMP groups with resilient
buckets and a next-hop table, while commands rewrite the tables without dropping, stalling or
wrongly answering a lookup. The target is 360 MHz on ASAP7.

```
 s_axis_req ─► front end ─► root stage ─► walk stages 1..14 ─► result stage ─► output FIFO ─► m_axis_res
  (AXI4-S)     credits,     root block,    one node bank       result table,    credits back
               epoch,       short-A/B      per stage           ECMP, next hop,
               range match                                     merge
                   │
                   └─► ACL key (no ACL unit yet: the default ACL action applies)

 s_axi (AXI4) ─► command queue ─► dispatcher ─► route engine ─┐   allocators, epoch unit
 s_axil ───────► registers, error log, irq       ECMP manager ─┼─► commit sequencer ─► token into
                                                                │   completion queue     the pipeline
```

The specification is in `doc/`: `architecture.rst` (units, pipeline, tables, trie layout, commit
and epoch rules), `interface.rst` (ports, request and result layouts, commands, registers,
ordering), `ordering_model.rst` (the Murphi models), `design_review.rst` (plan review findings and
the tests that cover them) and `verification.rst` (test plan). Software sees the block through
`sw/apl_regs.h`.

## Features

- One lookup per cycle, 41 cycles from request handshake to result for both families, results in
  request order. Credit-based intake against a 64-entry output FIFO, so output backpressure stops
  intake and never loses a lookup, and `s_axis_req_tready` stays high while `m_axis_res_tready`
  is high.
- Per-VRF route trie: a 256-entry root block on the first 8 address bits, short nodes for /0 to
  /7, and 14 stride-4 stages (one node bank each) with popcount addressing. IPv4 uses stages 1 to
  6 and passes 7 to 14 without reading them. IPv6 goes to /64.
- Result stage with the result table, ECMP groups of 64 or 256 buckets selected by the flow hash,
  the next-hop table and the outcome merge with its order of precedence.
- Every table RAM behind a SECDED table bank with a fixed-timing lookup slot, a maintenance port
  served only in free slots, a staged commit written by the commit token, an init sweep, a
  scrubber and error injection. Arrays over 4,096 bits map to ASAP7 fakeram macros.
- Route engine (insert, replace, delete, audits) that rebuilds the changed path copy-on-write into
  fresh arrays and commits with one word. ECMP manager (next-hop write, group create and delete,
  member add, remove and swap by the resilient reassignment rule, audits).
- Buddy allocators on hierarchical free bitmaps, the epoch stamp and per-epoch counters, the
  deferred-free queue, and a commit sequencer that grants commits in command queue order and
  injects each commit as a token in an idle entry slot.
- AXI4 command and completion windows, AXI4-Lite registers (identification, status, queues,
  interrupt, ECC counters and error log, free counts, epoch state, miss and default ACL actions,
  scrub rate, error injection), level interrupt.
- Two 64-entry port range matchers after the range-addressable table of the CLNS
  memory-reduction paper (Section III.A), with active and shadow copies, and the 320-bit ACL key.

## Builds

| Build | File list | Use |
|---|---|---|
| default | `rtl/apl_default.f` | shipped build (256 VRFs, 256K results, 64K next hops, 4K groups) |
| 1/16 scale | `rtl/apl_scale16.f` | every depth divided by 16; the build for layout |
| small | `rtl/apl_small.f` | tests (2 VRFs, 64-node banks) |

`rtl/apl_macros.f` holds the simulation models of the ASAP7 fakeram macros, which synthesis takes
as black boxes.

## Running the checks

The test command is `make ci`, which `.ci/run` calls after installing the pinned Python packages
(`requirements.txt`). It runs:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the three builds, and a Verible format check |
| `make elab` | Yosys (`read_slang`) reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy and runs its test |
| `make test` | every cocotb unit and top-level test under `dv/tests` on Verilator, fixed seeds, bound checkers on |

`make model` runs the Murphi ordering models (`dv/murphi/`, needs the `rumur` package) and is not
part of CI.

## Measured results

MEASURED_PLACEHOLDER

## Known issues

KNOWN_PLACEHOLDER

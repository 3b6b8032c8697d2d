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

Each figure is printed by the named test, which `make test` runs on the small build unless stated.
Targets are the requirements' figures.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Lookup latency, request handshake to result | at most 64 cycles, equal for both families | 41 cycles for IPv4 and IPv6 on every result taken with the output idle | `dv/tests/top/test_top_lookup.py` (random traffic) |
| Lookups lost at 83% offered load with random output backpressure | 0 | 0 of 24,000 (small) and 0 of 12,000 (1/16 scale) | `dv/tests/top/test_top_lookup.py` |
| Cycles with `s_axis_req_tready` low while `m_axis_res_tready` is high | 0 | 0 | `dv/tests/top/test_top_lookup.py` |
| The same two figures with route updates running, 1/16 scale | 0 and 0 | 0 lost of 17,958 results, 0 cycles, requests accepted in 81.1% of cycles | `dv/tests/top/test_top_routes.py` (`test_top_routes_scale16`) |
| Route changes at 83% load, 1/16 scale, 200 IPv4 changes with up to 16 queued | at least 1 per 1,800 cycles | 22.8 per 1,800 cycles; one at a time, push to completion mean 75, max 108 cycles | `dv/tests/top/test_top_routes.py` (`test_top_routes_scale16`) |
| Route change, command to completion, 17% of bank cycles free | at most 1,800 cycles per change | mean 105, max 215 cycles (400 IPv4 changes) | `dv/tests/unit/route/test_route_engine.py` (rate) |
| ECMP member add, 256 buckets, 17% free cycles, 1/16 scale | none stated | mean 291, max 857 cycles | `dv/tests/unit/ecmp/test_ecmp_groups.py` |
| Mutants killed | 30 rows, at most two waived | 28 killed, 2 waived | `make mutants` |
| Capacity at 1/16 scale, generated data-center mix (`dv/tests/cases/dc_prefix_mix.py`) | 8K IPv4 and 2K IPv6 prefixes | 4,910 IPv4 and 1,188 IPv6 before the first TABLE_FULL | `pytest -m capacity dv/tests/top/test_top_routes.py` (about 14 minutes, not in `make test`) |

The bank-to-route ratios of the default build are still the starting values of the architecture,
because the capacity run above does not reach its target yet.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found by a test or
a review, with its reason.

- ACL hash groups, the overflow array, the ACL update engine and the rule table are not built.
  Every lookup is an ACL miss and takes the default ACL action register, and rule, pattern and
  range commands complete with BAD_COMMAND. The range matchers and the ACL key exist, but nothing
  writes the range tables yet.
- The IPv6 host table is not built. A /128 route command and host-table audits complete with
  BAD_COMMAND.
- The route engine takes the allocator reserve on a delete but does not restore it with the
  second commit that the specification requires, so after such a delete a later delete at a full
  bank can fail with TABLE_FULL (review finding 10). `test_top_routes_full_table_small` shows it
  (the node-bank free count of the largest class stays 0 after the delete and a FENCE) and is
  marked as an expected failure until the rule is built.
- The 1/16-scale capacity target is missed: 4,910 IPv4 and 1,188 IPv6 prefixes of the generated
  mix go in before the first TABLE_FULL, against 8K and 2K. The first failure is an IPv6 /48 that
  needs a 16-node array in node bank 11 while only the reserve is left at that size (every /48
  takes its own bank-11 node and arrays round up to powers of two). The IPv4 banks were at most
  52% full. The bank depths need to be set from this mix. The run takes about 14 minutes and is
  selected with `-m capacity`, so `make test` skips it.
- The ACL targets (20K rule changes per second, 90% placement of a 512-rule set outside the
  overflow array) cannot be measured until the ACL units exist.
- Coverage, formal proofs (SymbiYosys), `make synth` and `make pnr` are not written, so no cell
  count, timing or layout figure exists. The 360 MHz figure rests on per-unit logic estimates only.
- The ECMP member table holds about 12.7K flops at 256 buckets per group and the allocators'
  lost-word flags about 42.8K flops in the default build. Both are likely to exceed the 40,000-cell
  budget per layout run and need smaller structures.
- `make ci` took about 35 minutes on 8 cores (`.ci/run` on a clean clone), far past the ten-minute
  aim. Most of it is the 30 mutant runs, each of which compiles its own Verilator model.
- The whole-walk test does not run on the default build (its init sweep takes 131,072 cycles).
  The default build is covered by the stage tests, the result, control, ECMP and route unit tests,
  lint and elaboration.
- Two mutants are waived (reasons in `dv/mutants/mutants.tsv`): m010 as equivalent, and m031,
  which no test kills and whose equivalence is not proven.


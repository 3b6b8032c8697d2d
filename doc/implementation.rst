Antipolo-LPM implementation
===========================

.. default-role:: literal

The block is implemented on ASAP7 at one clock of 360 MHz (2,777 ps). Each layout unit is
synthesized and timed alone at 1/16 scale, the whole chip is synthesized module by module and
timed flop to flop at the small, 1/16-scale and default builds, and the 1/16-scale build is laid
out unit by unit with the stock OpenROAD flow. The synthesis scripts, the port budget of the unit
runs and the report of each target are described in :doc:`verification` (section "Synthesis and
timing"). None of these targets is part of `make ci`:

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Target
     - What it does
     - Why it is outside CI
   * - `make synth-units`
     - each layout unit of `syn/units.txt` synthesized alone at 1/16 scale with Yosys (slang front end, ASAP7 RVT cells at the slow corner, fakeram macros and the unit's `parts=` instances as black boxes), buffered and timed at 360 MHz by OpenROAD against a stated port budget
     - 8 minutes with two units at a time (`UNIT_JOBS=2`)
   * - `make synth`
     - the whole 1/16-scale and default builds: one Yosys run per kept module, each module netlist buffered and sized by OpenROAD against its port budget, then linked and timed in OpenSTA (`make synth-small` does the same for the small build)
     - 21 minutes for the default build with three module runs at a time and 22 minutes for the 1/16-scale build with two, each with its chip timing (8.7 GB for the default build)
   * - `make pnr`
     - the stock OpenROAD flow from synthesis to routing on each layout unit of `syn/pnr/units.txt` at 1/16 scale, then `syn/pnr/report.py`; see Layout
     - 14 to 18 minutes for a walk stage and 32 minutes for the epoch unit (12,000 cells), each on two cores of a loaded machine
   * - `make netlist`
     - the route churn test (`RouteChurnTest`) on the synthesized small netlist in Verilator, and a reset from unknown state on the same netlist in Icarus
     - gate-level simulation, run after `make synth-small`

Synthesis
---------

A layout unit is a module of the design, listed in `syn/units.txt`. A unit larger than 40,000 cells
as a whole is laid out in parts along its module boundaries: its row names the sub-instances
(`parts=`) that are units of their own, and `make synth-units` keeps them as black boxes and times
only the paths that stay outside them. The figures below were printed by `make synth-unit-<unit>`
for each of the 83 units on `b44d1d9`, two units at a time (worst setup slack at the slow corner
against the port budget of the unit timing script). Every unit is under 40,000 cells and meets
360 MHz. `top` (260 cells, 181 flops) holds the walk's result delay, which keeps the walk's answer
until the extension is done, and its timed paths are the one-gate paths of that delay (+2,634.3
ps). The rest of its logic runs only between part pins, and the whole-chip run times it. The front
end's worst path runs from the returned credit to the commit token's taken output, and the result
stage's is the bypass arc from `m_axis_res_tready` to the returned credit against its 250 ps
budget.

.. list-table::
   :header-rows: 1
   :widths: 40 30 10 10 10

   * - Layout unit
     - Parts laid out apart
     - Cells
     - Flops
     - Worst setup slack (ps)
   * - `front_end`
     - `u_src_range`, `u_dst_range`
     - 2,208
     - 993
     - 623.4
   * - `src_range` (`dst_range` is the same module)
     -
     - 22,452
     - 4,304
     - 602.0
   * - `root_stage`
     -
     - 532
     - 220
     - 686.1
   * - `walk_stage_8`
     -
     - 672
     - 252
     - 200.8
   * - `walk_stage_6`
     -
     - 655
     - 252
     - 263.4
   * - `walk_stage_5`
     -
     - 566
     - 252
     - 692.0
   * - `node_bank_5`
     -
     - 2,816
     - 257
     - 872.7
   * - `result_stage`
     -
     - 12,133
     - 2,148
     - 195.0
   * - `host_table`
     - `u_way0_bank`, `u_way1_bank`
     - 14,950
     - 2,564
     - 1,437.6
   * - `host_way_0` (`host_way_1` is the same module)
     -
     - 13,771
     - 1,406
     - 877.0
   * - `extension`
     - `u_anchor_table`, 15 stages and 15 banks
     - 624
     - 540
     - 1,842.9
   * - `anchor_table`
     - `gen_way[0].u_bank`, `gen_way[1].u_bank`
     - 15,597
     - 2,273
     - 792.2
   * - `anchor_way_0` (the other way bank is the same module)
     -
     - 14,339
     - 1,468
     - 897.6
   * - `ext_stage_2`
     -
     - 565
     - 252
     - 681.3
   * - `ext_stage_9` (stages 3 to 15)
     -
     - 567
     - 252
     - 699.4
   * - `ext_stage_16`
     -
     - 637
     - 252
     - 165.7
   * - `ext_bank_2` (each of 15)
     -
     - 1,818
     - 230
     - 908.9
   * - `acl_lookup`
     - groups, overflow array, priority unit, rule bank
     - 1,633
     - 1,283
     - 804.9
   * - `acl_group` (each of 8)
     - `u_table0`, `u_table1`
     - 3,438
     - 330
     - 1,055.7
   * - `acl_bucket_table` (compare, each of 16)
     - `u_bank`
     - 3,316
     - 122
     - 1,529.0
   * - `acl_bucket_bank` (SECDED bank, each of 16)
     -
     - 39,119
     - 3,707
     - 847.1
   * - `acl_overflow`
     -
     - 38,079
     - 6,973
     - 1,021.7
   * - `acl_priority`
     -
     - 12,296
     - 792
     - 756.8
   * - `acl_rule_bank`
     -
     - 2,036
     - 246
     - 892.9
   * - `route_engine`
     - `u_host`
     - 33,506
     - 5,555
     - 1,104.3
   * - `host_update`
     -
     - 38,317
     - 4,430
     - 746.1
   * - `acl_engine`
     - `u_sequencer`
     - 30,592
     - 5,995
     - 477.7
   * - `acl_engine_sequencer`
     -
     - 12,692
     - 1,306
     - 808.1
   * - `ecmp_manager`
     -
     - 35,041
     - 6,137
     - 920.1
   * - `alloc_set` (with the epoch unit)
     - 16 allocators
     - 11,151
     - 2,087
     - 647.1
   * - `alloc_node_1`
     -
     - 5,495
     - 743
     - 459.2
   * - `alloc_node_5`
     -
     - 7,176
     - 979
     - 469.0
   * - `alloc_result`
     -
     - 9,824
     - 1,351
     - 424.5
   * - `alloc_bucket`
     -
     - 4,560
     - 537
     - 411.8
   * - `epoch_unit` (inside `alloc_set`)
     -
     - 11,862
     - 2,199
     - 558.2
   * - `control`
     - `u_command_queue`, `u_completion_queue`, `u_registers`
     - 10,858
     - 1,813
     - 740.8
   * - `command_queue`
     -
     - 1,269
     - 1,070
     - 1,496.7
   * - `completion_queue`
     -
     - 232
     - 44
     - 1,015.4
   * - `registers`
     - `u_error_log`
     - 4,275
     - 275
     - 1,597.5
   * - `error_log`
     -
     - 30,221
     - 3,588
     - 509.7

The rows not printed here stand for units of the same logic (walk stages, node banks and node
allocators of other depths, `dst_range`, `host_way_1`), which the same runs printed with figures
like those shown, and the default-build node bank 5 (10,265 cells, +876.7 ps). The least margins
are walk stages 9, 11 and 12 and extension stage 16 (+165.7 ps each, from the bank's read data to
the best match, an output budgeted at 30% of the period), then walk stages 7, 8, 10 and 14 (+200.0
to +200.8 ps). The unit timing checks a path that crosses a unit port only against the port
budget.

The anchor probe drives the way macro addresses in cycle 0 from the CRC hash of the VRF and the
upper 64 address bits, but the way banks are parts of `anchor_table`, so its own run does not time
that path. A run of the anchor table with its way banks kept in (44,286 cells, the same port
budget, entry inputs at 30% of the period) times it: the worst path into a way macro address
starts at the commit token (+1,170.6 ps), and the hashed address bits reach it with
+1,403.7 ps.

Whole-chip timing
-----------------

`make synth` synthesizes the whole chip with one Yosys run per kept module. OpenROAD then buffers
and sizes each module netlist against the same port budgets as the unit runs, with a pin-only
view of each kept child, before OpenSTA links the buffered netlists and times the chip flop to
flop. `make synth-small` does the same for the small build, whose linked netlist
(`build/synth/small.v`) the netlist checks use. The counts below are taken after buffering, and
ABC's plain delay mapper gives more cells than the unit runs. The chip report counts a unit with
every module below it, so its `top` row repeats the chip's count and the `front_end` and
`acl_lookup` rows include their range matchers and groups. Each row below is a run from scratch on
the RTL of `86036e8`.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Worst setup slack (ps)
     - Failing endpoints
     - Credit bypass slack (ps)
     - Target
   * - small
     - 1,138,720
     - 138,651
     - +706.2
     - 0
     - +1,551.9
     - `make synth-small`
   * - 1/16 scale
     - 1,602,101
     - 142,160
     - +632.4
     - 0
     - +1,551.9
     - `make synth` (`synth-scale16`)
   * - default
     - 2,718,896
     - 247,725
     - +448.9
     - 0
     - +1,551.9
     - `make synth` (`synth-default`)

The default build's 153 module runs took 17 minutes three at a time (`SYNTH_JOBS=3`) beside
layout runs, and OpenSTA timed the linked chip in 3 minutes at 8.7 GB. Its worst path (+448.9 ps,
69 logic levels) runs inside the ACL engine from its rule directory through the sequencer to the
rule table update, and the worst path that leaves one unit's logic (+589.6 ps) runs from the
command queue's register file to its head register. The 1/16-scale build took 22 minutes with
`SYNTH_JOBS=2`, and its worst path (+632.4 ps) is that command queue path. Paths from the ACL
engine's sequencer through the slot port end in the groups, bucket banks and lookup at +832.4 ps
at 1/16 scale and at +864.2 ps in the default build.

The sequencer drives the slot read and audit requests from registers (the rule location and the
audit fields), and the slot port in the ACL lookup selects the addressed bank's ready as an
AND-OR. When the slot request came from the sequencer's next state, the 1/16-scale chip missed by
445.4 ps at 45,984 endpoints, all on one path of 84 logic levels from a cuckoo planner register
through a bucket bank's `req_ready` and a 16-way multiplexer chain into the slot request, which
fans out to every bucket bank.

A maintenance write to a one-slice bank is encoded and written to the macro in the cycle of its
grant, so the engine's request logic, the SECDED encoder and the macro's setup share one cycle
across a unit port. The linked chip times that path at +821.5 ps in the default build, from the host update unit through the SECDED encoder of a host-table way to
the write data of its macro, so it keeps no register of its own.

Layout
------

`make pnr` lays out the 1/16-scale build unit by unit. Every instance of the build, `apl_top`
and its wrappers included, belongs to exactly one layout unit of `syn/units.txt`, and
`syn/pnr/units.txt` lists the units that `make pnr` runs with the units that each stands for.
`syn/pnr/extract.tcl` cuts a unit out of the elaborated build (`build/synth/scale16.il`), so it
keeps the parameters and interface widths of its instance in `apl_top`. The stock OpenROAD flow
in `$FLOW_HOME` then takes it from synthesis to routing with one configuration
(`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`): the slang front end with `-noabc`,
ASAP7 RVT cells, the fakeram macros of `rtl/apl_macros.f` from their LEF and Liberty files, and
the slow (WC) and fast (BC) corners.

A unit whose row lists `parts=` is laid out as its own logic alone. Its parts are removed, and the
part pins that its logic uses become its ports: a part input is a unit output, and a part output
is a unit input. A part output that comes straight from a flop of the part gets the flop budget
below, and every other one gets the logic budget. A wire that runs from one part to another, or
from a unit port straight to a part, holds no logic of the unit and is left to the routing
between units. The parts are not placed as macros from their own abstracts.

The core of a unit is sized for 40% utilization. A unit whose synthesized cells take less than
40 µm² (`top`, for one) gets a fixed core of 10 µm by 10 µm instead, because a core sized by
utilization would leave no room for the tap cells and the placer's density bound.

A unit with many ports gets a die sized for its pins as well. The pin placer keeps two tracks
between pins on M4 and M5, whose pitch is 48 nm, so a pin takes 96 nm of die edge, and the die side
is the larger of the side for the cell area and the side for every pin with a quarter of the edge
to spare. The pins are counted on the ports of the unit, and the function arguments with which the
extracted netlist writes its multiplexers are skipped. The ACL bucket table (3,125 pins) gets a
94 µm die this way, at 8% utilization.

Where that side would pass 100 µm, the pins also go on M6 and M7, still two tracks apart, which
takes 54.9 nm of edge a pin. If the pins would still set the die of a unit without macros, they go
on every track of the four layers, which takes 27.4 nm of edge a pin. A unit with macros keeps two
tracks between pins, because its macros block M1 to M4 over their area. With pins on every track,
the ACL lookup wrapper overflowed in global routing on an 83 µm die while its macros stood against
the die edges.

The extracted units of `66b0e92` count these pins: `acl_engine` 9,362, `acl_engine_sequencer`
8,511, `control` 8,196, `acl_lookup` 6,053, `route_engine` 4,924, `acl_bucket_bank` 4,192,
`host_update` 3,496 and `ecmp_manager` 2,022. The sequencer keeps its pins two tracks apart on M4
to M7 and gets a 147 µm die, like the ACL group (Single units). The ACL engine (34,359 cells) and
the route engine (36,073 cells) get dies set by their cells.

A unit with macros also gets a die that fits them. The die side is at least the longer side of
any macro with its 2 µm halo and 10 µm of rows beside it, and at least the side at which the macros
with their halos fill half the core. A core sized by area alone was narrower than the 166.6 µm
height of the `fakeram7_2048x39` of node banks 6 and 11, which stopped the floorplan, and the eight
`fakeram7_256x34` of the other 1,024-node banks could not be tiled with their halos in a 91 µm
core, which stopped the macro placer. Node bank 8 gets a 100 µm die this way and node bank 6 a
183 µm die. Of the units laid out before this rule, it gives `short_b_bank` a 68 µm die in place of
66 µm and `acl_rule_bank` 85 µm in place of 81 µm, and both were laid out again.

The macro placer is left to place the macros of every unit but one. The ACL lookup wrapper
(`acl_lookup`, 6,053 pins on a 104 µm die) places its seven key delay register files with
`syn/pnr/macro_row.tcl`, in one row across the centre of the core with 6 µm channels between them.
A register file blocks M1 to M4 over its whole area and has its pins on its left side, so each
channel takes the pins of the register file on its right. The macro placer had put them against
the die edges, where they block the M2 and M4 tracks that the pins of the left and right edges
need, and global routing overflowed around them in every run, on dies of 64 to 104 µm.

Layout units
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Layout unit
     - Stands for
   * - `top`
     - the logic of `apl_top` and of the walk wrapper outside their units (error-injection fan-out,
       its answer gather, the init-done gather, the walk's result delay and the idle long-prefix
       maintenance ports)
   * - `front_end`
     - the front end without its two range matchers
   * - `src_range`
     - both range matchers
   * - `root_stage`
     - itself
   * - `walk_stage_8`
     - walk stages 1 to 4, 7 to 10 and 12 to 14 (1,024-node banks)
   * - `walk_stage_6`
     - walk stages 6 and 11 (2,048-node banks)
   * - `walk_stage_5`
     - walk stage 5 (8,192-node bank)
   * - `root_bank`, `short_a_bank`, `short_b_bank`
     - themselves
   * - `node_bank_8`
     - node banks 1 to 4, 7 to 10 and 12 to 14
   * - `node_bank_6`
     - node banks 6 and 11
   * - `node_bank_5`
     - node bank 5
   * - `result_stage`
     - itself, with its four banks and the output FIFO
   * - `host_table`
     - the host table without its two way banks
   * - `host_way_0`
     - both host way banks
   * - `extension`
     - the extension without its anchor table, stages and banks (error-injection fan-out and the
       inline-hit delay)
   * - `anchor_table`
     - the anchor table without its two way banks (hash, probe compare, first extension step and
       stash)
   * - `anchor_way_0`
     - both anchor way banks
   * - `ext_stage_2`, `ext_stage_16`
     - themselves
   * - `ext_stage_9`
     - extension stages 3 to 15
   * - `ext_bank_2`
     - extension banks 2 to 16 (256-node banks)
   * - `acl_lookup`
     - the ACL lookup wrapper's own logic (delay lines, key delay RAM, error-injection fan-out, slot
       request decode and ready select)
   * - `acl_group`
     - the eight ACL groups without their bucket tables, each with its link of the answer chain
   * - `acl_bucket_table`
     - the 16 bucket tables without their banks
   * - `acl_bucket_bank`
     - the 16 bucket banks
   * - `acl_overflow`, `acl_priority`, `acl_rule_bank`, `host_update`, `ecmp_manager`, `acl_engine_sequencer`
     - themselves
   * - `control`
     - the control unit without its two queues and its register file
   * - `command_queue`, `completion_queue`
     - themselves, with their register files
   * - `registers`
     - the register file without its error log
   * - `error_log`
     - itself
   * - `route_engine`
     - the route engine without host update
   * - `acl_engine`
     - the ACL engine without its sequencer
   * - `alloc_set`
     - the allocator set with the epoch unit, without its 16 buddy allocators
   * - `alloc_node_1`
     - node allocators 1 to 4, 7 to 10 and 12 to 14
   * - `alloc_node_6`
     - node allocators 6 and 11
   * - `alloc_node_5`, `alloc_result`, `alloc_bucket`
     - themselves

A walk stage differs from another of the same bank depth only in the key nibble it reads and in its
last-stage flag, which is constant in stages 1 to 4 and 14, so stage 8 stands for them. Node banks
of one depth, node allocators of one depth, the 16 ACL bucket banks and the two host way banks
differ only in the table number that error injection compares. The extension stages and banks share
one bank depth at 1/16 scale, so `syn/units.txt` lists only stages 2, 9 and 16 and bank 2 of the
extension, and the two anchor way banks are represented by way 0. The eight ACL groups are the same
logic, and so are the 16 bucket tables. The epoch unit also has a row of its own in `syn/units.txt`,
so that `make synth-units` and a layout run can take it apart from the allocator set.

The ACL engine and the ACL lookup meet on one slot port (request and answer) and one rule port.
The lookup wrapper decodes a slot request to the 16 bucket tables and the overflow array and
selects the addressed bank's ready. The answers merge by OR along a chain that starts at the
overflow array and passes through the eight groups, each of which ORs in its two tables' answers,
so no answer field is logic of the wrapper. On the extraction of `6c54fd5` the wrapper has 6,094
pins (6,053 before), the ACL engine without its sequencer 9,392 (9,362) and each ACL group 3,589
(665, the four 731-bit answers of its chain and tables). The request fields reach the 17 banks as
wires between units, so no unit run times their fan-out, and the whole-chip run times it without
wire delay.

Until that change the decode and merge sat in a layout unit of the ACL engine,
`acl_engine_ports`, which was never laid out. On `66b0e92` it had 26,007 pins for 21,672 cells
(2,023 µm²), and 24,382 of them faced the ACL lookup: a 670-bit request copy and a 670-bit answer
for each of the 16 bucket tables and the overflow array, and the rule table's port. With a pin on
every track of M4 to M7 and a quarter of the edge to spare they needed a 223 µm die, on which the
pin placer estimated 2.6 m of wire on the pin nets. A trial that left the request copies to the
routing between units (13,243 pins on a 228 µm die) was stopped in global placement after 18
minutes.

The control unit is laid out as its own logic and four parts, because the flow synthesized it whole
to 47,518 cells.
On `9692289` the flow's synthesis step, run after the extraction of `make pnr`, gives the cells
below, with the register files of the two queues counted as cells. The three engines' copies of the
command queue's 1,024-bit head, and the error and free-count inputs of the register file, are then
left to the routing between units, so `control` has 3,767 pins in place of 8,196. The error log and
the register file get the flop budget on the inputs that bank error registers, allocator free counts
and queue counters drive (`registered=`).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Layout unit
     - Cells
     - Register files
     - Pins
   * - `control`
     - 12,836
     - 0
     - 3,767
   * - `command_queue`
     - 261
     - 23
     - 2,082
   * - `completion_queue`
     - 272
     - 4
     - 542
   * - `registers`
     - 5,829
     - 0
     - 2,371
   * - `error_log`
     - 27,475
     - 0
     - 1,803

The result stage stays in one piece. Its 45,207 cells are those of its layout, and the flow
synthesizes it to 11,948 cells, of which 35 are its fakeram macros.

Port delays
~~~~~~~~~~~

The clock period is 2,777 ps (360 MHz, rounded down), set once as ``APL_PERIOD_PS`` in the
`Makefile`, which every synthesis, timing and layout run reads. A unit run times each port against
a share of the period outside the unit, and the shares of the two units at a crossing and the wire
between them add up to at most the period. `syn/budget.tcl` holds the rule, and the unit
synthesis, the module runs of `make synth` and the layout SDC all apply it.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Signal at a crossing
     - Producer's output deadline
     - Consumer's input arrival
   * - Driven through logic (the default)
     - 1,388.5 ps (0.5)
     - 1,666.2 ps (0.6)
   * - Leaving a flop through buffers and inverters alone
     - 194.4 ps (0.07)
     - 277.7 ps (0.1)
   * - Chip port (``s_axis_req_*``, ``m_axis_res_*``, ``s_axi_*``, ``s_axil_*``, ``irq``)
     - 2,221.6 ps (0.8)
     - 555.4 ps (0.2)
   * - Walk and extension stage step (``node_addr_out``, ``node_valid_out``, ``context_out`` to the next stage's ``_in`` ports)
     - 1,527.4 ps (0.55)
     - 1,721.7 ps (0.62)
   * - Lookup slot of a table bank (``slot.read``, ``slot.addr``, ``slot.commit``)
     - 1,943.9 ps (0.7)
     - 2,110.5 ps (0.76)
   * - Credit bypass (``credit.release_credit``)
     - 805.4 ps
     - 1,083.4 ps

The producer must deliver a signal by its deadline and the consumer may use it from its arrival,
so the difference is the wire between the two units, with the clock skew between them. Every
consumer takes the arrival of its row, and every producer the deadline of its row. A unit knows
which of its outputs leave a flop from its own netlist, but an input counts as flop-driven only
where `syn/units.txt` lists its prefix (``registered=``) or, for a unit with parts, where the part
output leaves a flop at extraction. The last three rows are the signals that pass through logic in
more than one unit within the cycle, each split along its whole path. A walk stage steps through
its node from the bank's registered word and delivers the next address by 0.55 of the period, the
next stage passes it and its read through buffers to its bank and compares the commit token of
the context by 0.7, and the bank has the rest of the period to the RAM pins. The credit bypass
enters the result stage as the chip input ``m_axis_res_tready`` (555.4 ps), takes 250 ps there,
crosses 278 ps of wire and leaves the front end as ``s_axis_req_tready`` against the chip's output
share. The arc had 100 ps at first, but in the result stage's layout the port buffers took 75 ps
of it and its two gates 28 ps.

Any other arc from an input through logic to an output of one unit gets a negative budget from
these rows, so the unit fails its timing until the RTL registers the signal on one side of the
crossing or the signal gets a split row of its own. The units that fail this way are listed under
Results.

Hold takes a skew budget of 20 ps between the clocks of two neighbouring units, which the top
clock tree must meet. An output must hold for 40 ps after its unit's clock (a minimum output
delay of -40 ps), so an input changes no sooner than 20 ps after its own unit's clock (its minimum
input delay). The port delays of a layout are measured from the clock pin of one flop of the unit,
because its neighbours' flops sit on the same clock tree within that skew. From an ideal clock,
every input would miss hold by the whole insertion delay, which is about 120 ps at the fast
corner. Hold is repaired to a 10 ps margin, because the routed parasitics of the first walk
stage left it 2.5 ps short at the slow corner without one. A unit with a macro whose cells and
macros fill a die over 100 µm on a side at 40% is repaired to 60 ps instead, because its clock
reaches the macros through long wires and delay buffers, and routing took about 35 ps of the hold
slack that repair had left at the write inputs of node bank 5. The wider margin is not used
everywhere, because the delay lines of the ACL lookup wrapper would then need more hold buffers
than repair allows. The ACL lookup wrapper is repaired to 30 ps, because routing took 12 to 20 ps
of the hold slack that repair had left at the key inputs of its register files, and with the 10 ps
margin they missed hold by 2.5 ps at the fast corner.

Clock tree synthesis of a unit with the 60 ps margin clusters the clock pins of its macros within
40 µm, in place of the stock 333 µm. With the stock setting, one leaf buffer in the result stage
drove four macros of its bucket pool across the core (183 fF, 1,989 ps of slew after global
routing), and the late macro clock failed setup and hold by hundreds of picoseconds. A cluster
size of 1 is not used, because it stops clock tree synthesis with a crash.

A unit with the 60 ps margin also repairs hold once more after detailed routing
(`syn/pnr/routed_hold.tcl`). The hook extracts the routed parasitics with OpenRCX, and where the
worst hold slack at either corner is below 10 ps it inserts hold buffers to that margin, legalizes
them, routes their nets again incrementally and extracts once more, in two rounds at most. Hold
repair before routing sees the clock wires only as estimated, and the routed clock load of node
bank 5 made its macro clock late enough to miss hold in spite of the 60 ps margin. Where the routed
slack already reaches 10 ps the hook changes nothing. You can apply it to another unit with
`APL_ROUTED_HOLD=1` on the make command line. On the completion queue it inserted 6 buffers and
raised the fast-corner hold slack from 4.8 ps to 11.0 ps in 3 minutes, with no DRC violation.

Results
~~~~~~~

A unit passes when every net is routed, the detailed router reports no DRC violation, and setup
and hold slack are 0 or more at both corners. Two units run at a time on two cores each
(`PNR_JOBS`, `PNR_CORES`), and `PNR_UNITS` selects units. `make pnr-report` prints the table
below from the reports and logs under `build/pnr/<unit>`, and fails on a unit that did not pass,
did not finish or left out a report.

The layout units routed so far, as `make pnr-report` prints them, with the one that fails (slack in
ps, runtime and peak memory summed and taken over the flow's steps, on two cores of a shared 8-core
machine, at a load of 15 to 27 for the runs before `39d2ce0` and of about 8 to 10 for the later
ones). The tree column names the commit of the run.

.. csv-table::
   :header-rows: 1

   Layout unit, Tree, Cells, Area (µm²), Utilization, Setup WC, Hold WC, Setup BC, Hold BC, DRC, Runtime, Peak memory, Result
   `walk_stage_8`, earlier, "1,326", 188, 46.6%, 555.5, 11.1, "1,025.4", 16.3, 0, 14 min, 1.3 GB, pass
   `walk_stage_6`, earlier, "1,388", 196, 46.1%, 480.3, 12.0, "1,034.3", 17.2, 0, 14 min, 1.3 GB, pass
   `walk_stage_5`, earlier, "1,261", 180, 46.9%, 766.6, 12.3, "1,023.3", 17.4, 0, 18 min, 1.2 GB, pass
   `root_stage`, earlier, "1,242", 170, 48.4%, 738.8, 13.7, "1,009.0", 17.2, 0, 26 min, 1.2 GB, pass
   `acl_rule_bank`, "`603ac63`, die sized for macros", "3,648", "2,483", 36.1%, 746.3, 55.9, 953.8, 7.3, 0, 7 min, 2.6 GB, pass
   `front_end`, "`dba0fa0`, one core", "3,781", 588, 46.0%, 496.5, 26.6, 705.4, 23.1, 0, 12 min, 1.5 GB, pass
   `epoch_unit`, `7168429`, "12,344", "1,680", 41.0%, 674.2, 81.3, 911.5, 47.6, 0, 32 min, 4.1 GB, pass
   `top`, `86036e8`, 193, 12, 12.6%, 767.9, 61.8, 960.9, 38.6, 0, 1 min, 1.0 GB, pass
   `alloc_bucket`, `39d2ce0`, "5,500", 912, 40.8%, 476.3, 49.6, 819.8, 18.1, 0, 58 min, 3.6 GB, pass
   `alloc_node_1`, `47c55fa`, "6,732", "1,077", 41.3%, 404.9, 42.0, 803.2, 16.0, 0, 39 min, 3.5 GB, pass
   `alloc_node_6`, `47c55fa`, "6,850", "1,110", 41.3%, 591.8, 52.4, 885.0, 18.6, 0, 39 min, 2.7 GB, pass
   `alloc_node_5`, `47c55fa`, "8,396", "2,106", 40.5%, 457.8, 54.5, 819.1, 18.9, 0, 49 min, 3.5 GB, pass
   `alloc_set`, `47c55fa`, "12,705", "1,699", 41.3%, 630.4, 71.4, 894.0, 40.0, 0, 58 min, 4.5 GB, pass
   `acl_bucket_table`, "`47c55fa`, die sized for pins", "7,654", 692, 8.2%, "1,169.5", 15.7, "1,574.4", 15.7, 0, 35 min, 5.3 GB, pass
   `acl_priority`, `47c55fa`, "16,308", "1,798", 44.6%, 665.2, 55.3, "1,365.2", 28.0, 0, 70 min, 4.5 GB, pass
   `root_bank`, `3551a68`, "4,428", "13,855", 40.5%, 720.0, 89.3, 935.6, 29.3, 0, 42 min, 7.5 GB, pass
   `acl_lookup`, "`86036e8`, die sized for pins", "11,378", "1,849", 17.5%, 698.9, 43.3, 925.4, 8.6, 0, 21 min, 5.8 GB, pass
   `short_a_bank`, `b3817d1`, "7,471", "1,060", 41.4%, 618.9, 60.0, 966.6, 36.2, 0, 65 min, 3.1 GB, pass
   `short_b_bank`, "`603ac63`, die sized for macros", "2,566", "1,721", 39.6%, 745.6, 47.7, 953.5, 12.1, 0, 6 min, 2.0 GB, pass
   `alloc_result`, `ed7199a`, "11,427", "3,557", 40.0%, 471.4, 52.5, 823.8, 18.5, 0, 29 min, 4.8 GB, pass
   `host_way_0`, `ed7199a`, "21,087", "6,436", 43.9%, 652.5, 91.1, 897.1, 53.4, 0, 53 min, 7.9 GB, pass
   `node_bank_8`, "`603ac63`, die sized for macros", "3,958", "3,406", 35.6%, 730.9, 38.2, 936.2, 23.2, 0, 11 min, 3.5 GB, pass
   `node_bank_6`, "`603ac63`, die sized for macros", "5,512", "7,186", 22.0%, 510.1, 70.5, 807.4, 27.7, 0, 11 min, 3.5 GB, pass
   `host_table`, `ed7199a`, "18,466", "2,930", 42.1%, 888.6, 10.5, "1,068.3", 8.3, 0, 53 min, 6.3 GB, pass
   `ecmp_manager`, "`b0ce9e3`, four cores", "50,111", "7,919", 44.8%, 344.5, 114.2, 925.7, 44.6, 0, 90 min, 15.2 GB, pass
   `control`, `86036e8`, "14,679", "1,801", 43.9%, 341.5, 44.4, 770.0, 29.3, 0, 32 min, 4.6 GB, pass
   `registers`, `86036e8`, "8,600", 759, 15.6%, 797.6, 58.2, 948.3, 34.0, 0, 16 min, 4.0 GB, pass
   `error_log`, `86036e8`, "28,926", "3,769", 41.7%, 268.4, 7.1, 735.4, 9.3, 0, 83 min, 9.4 GB, pass
   `completion_queue`, "`b31c099`, one core", "2,253", "1,093", 33.8%, 868.7, 44.6, "1,002.8", 4.8, 0, 9 min, 1.6 GB, pass
   `acl_group`, "`7fcfedf`, die sized for pins", "7,434", 763, 21.3%, 466.5, 84.1, 777.6, 43.6, 0, 20 min, 4.0 GB, pass
   `src_range`, `7fcfedf`, "27,553", "3,703", 41.0%, 243.8, 94.2, 650.3, 44.7, 0, 47 min, 8.2 GB, pass
   `node_bank_5`, "`124b6ca`, four cores", "9,873", "27,771", 40.5%, 607.9, 14.7, 906.8, 10.4, 0, 46 min, 9.0 GB, pass
   `acl_engine_sequencer`, "`124b6ca`, four cores, die sized for pins", "25,149", "2,519", 12.0%, 492.5, 53.0, 824.2, 14.4, 0, 72 min, 14.6 GB, pass
   `command_queue`, "`4379546`, four cores", "8,052", "3,222", 33.0%, "1,258.6", 10.7, "1,605.4", 7.3, 0, 13 min, 5.1 GB, pass
   `result_stage`, "`eebbd16`, four cores", "37,051", "112,485", 40.6%, -262.8, 89.2, 173.0, 19.2, 0, 116 min, 16.8 GB, fails setup

Every net of these units is routed. The walk stages were laid out on a tree before the bank changes
of `7168429`, which do not touch the walk stage module, and the root stage on a tree shortly before
it. The ACL group, a unit with parts, was laid out on the RTL of `7168429` with the extraction
described above. The front end was laid out again on `dba0fa0`, which times its credit input from
the 1,084 ps of the credit bypass split (Port delays), and its worst setup slack fell from +720.1 ps
on `b621b03` to +496.5 ps. The epoch unit was laid out alone from its own row of `syn/units.txt`,
although `alloc_set` is the layout unit that contains it. Its detailed routing took seven passes
(2,438, 214, 78, 3, 2, 2 and 0 violations) and 21 minutes. The ACL lookup wrapper ended global
routing with no overflow and 107 mm of wire, and its detailed routing took five passes (739, 107,
94, 3 and 0 violations) at a load of about 13. `top` was laid out on its fixed core. The walk
wrapper, whose own logic is three OR gates of its banks' error-injection answers, was a layout
unit of its own and passed on `7168429` (141 cells). Its pins were a merge of status bits whose
ends `top` holds, so its logic is now part of `top`, whose parts are the walk's stages and banks.
The RTL changes after `7168429` (the ACL engine's sequencer and port block, and the audit lane count
of the control unit's command check) touch none of these units, apart from the move of the port
block into the ACL lookup, which came after the ACL lookup's run on `3fb971f`. From `47c55fa` to the
trees of the later rows only the credit bypass changed the RTL, in the front end's intake and the
result stage, and of these units it touches only the front end, which was laid out on it. Taking
``rst_n`` out of the credit return on `68a12f3` changed the result stage alone. The root bank passes
with the 60 ps hold margin that the configuration gives a unit with a macro on a die over 100 µm,
where the 10 ps margin had left it 13.4 ps short at the fast corner on `47c55fa`. The ECMP manager
ran alone on four cores, beside simulation and synthesis jobs at a load of about 10. Its global
route had no overflow with 39.2% of M2 and 37.0% of M3 in use, and its detailed routing took seven
passes (13,838, 2,262, 1,460, 15, 6, 6 and 0 violations) in 52 minutes, and its 15.2 GB peak is the
unit's. That run counted 3,724 pins, the multiplexer function arguments included, and placed them on
M4 to M7. Counted on its ports (2,022), its pins now go on M4 and M5 of the same 135 µm die, and
that layout has not been run.

The epoch unit routes without a change to its floorplan, configuration or RTL. Its global route has
no overflow with 11.9% of the routing resources in use (28.9% of M2 and 24.8% of M3), and its signal
pin density per µm² of cell area (24.0) is that of the ACL rule bank (24.6). An earlier run was
stopped after 90 minutes in detailed routing on two cores of a loaded machine, with the same 2,438
violations after the first pass. It was slow rather than stuck, because pin access alone took 22
minutes there, 11 minutes at a load of about 20 and 2 minutes 41 seconds at a load of about 12.

Detailed routing of a unit on a large die needs more memory than its cell count suggests, for
example 7.5 GB for the root bank (4,428 cells on a 187 µm die) and 9.0 GB for node bank 5 (264 µm).

Single units
~~~~~~~~~~~~

The units below fail, have not been run to the end, or passed after earlier runs had stopped.
Release 1.0 does not wait for the units that fail or have not finished, and each of them is a
known issue of the release.

Node bank 5 passes on `124b6ca` with the hold repair after detailed routing (Port delays), after
two runs that missed hold. With the 10 ps repair margin on `7168429` it missed by 24.8 ps at the
fast corner and 15.3 ps at the slow one. With the 60 ps margin on `3551a68` it missed by 16.6 ps at
the slow corner and 2.9 ps at the fast one, where global routing had estimated +56.9 ps. The
failing path runs from the input `slot.addr[3]`, whose minimum input delay is 20 ps, through one
gate to the address of a `fakeram7_2048x39`. Clock tree synthesis balanced the macros against the
register tree with nine delay buffers and then drove four macros from one buffer (108 fF, 97 ps
slew), so their clock arrived 125 ps after that of the registers in the routed design, and the
macro's hold time is 50 ps. On `124b6ca`, with the macro clock pins clustered within 40 µm, the
first detailed routing still left hold 19.3 ps short at the slow corner and 4.9 ps at the fast one,
on the same macro address inputs. The first round of the hook inserted 19 hold buffers (+6.5 ps and
+5.5 ps) and the second 5 more (+14.7 ps and +10.4 ps), and each incremental detailed routing ended
with no violation. The hook took 26 of the 41 minutes of the routing step, on four cores at a peak
of 9.0 GB. A clock buffer per macro was not needed and has not been tried.

The result stage misses setup after two attempts, and its run on `eebbd16` (whose result stage
RTL is that of `86036e8`) is its best figure. On `b0ce9e3` it failed on one endpoint, the path from `rst_n` to
the credit output ``credit.release_credit`` (-512.6 ps), which the credit return without `rst_n`
(design review finding 32) has since removed. On `eebbd16`, on four cores in 116 minutes at
16.8 GB, every net is routed with no DRC violation, hold is met at both corners (+89.2 ps and
+19.2 ps) and setup at the fast corner (+173.0 ps). Three endpoints miss setup at the slow corner
(-262.8 ps worst, -289.7 ps in all). Each path runs from the bucket pool's maintenance input
(``bucket_maint.req_op``, given the late input budget of 834 ps) through the bank's write decode
to the address of a `fakeram7_2048x39` on the far side of the 526 µm core. Its last stretch is a
chain of buffers that ends in a BUFx2 driving 59.6 fF at 357 ps of slew, and 104 nets miss the
slew limit. Global routing had estimated -121.4 ps after repair. Clock tree synthesis first
stopped on one clock buffer that the 40 µm macro clusters had put more than 100 rows from a free
site, and `syn/pnr/long_clock_cts.tcl` now lets detailed placement search 200 µm by 100 µm for it.
The four banks of the result stage now register the maintenance request (architecture, Table
bank), which takes the engine inputs out of these paths, and the unit has not been laid out again
with it. The lookup slots still run from the unit inputs to the RAM pins.
Note that the unit and chip timing runs leave `rst_n` untimed, so the paths by which `rst_n` gates
the valid and ready outputs are timed only in layout.

The ACL engine's sequencer passes on `124b6ca` with its 8,511 pins two tracks apart on M4 to M7,
on a 147 µm die at 12% utilization, after two attempts that missed. On `3551a68` it had a 252 µm
die, because the arguments of the multiplexer functions in its extracted netlist were counted as
pins (14,644 for its 8,511). Its detailed routing there was stopped by the kernel at 10.1 GB in one
run, and it passed 19.9 GB at 10% of its first pass in the next, where it was stopped. With a pin
on every track it got a 73 µm die, on which global routing ended with no overflow and 56.6% of the
routing resources in use. Detailed routing from that global route, with the RTL and configuration
of `68a12f3`, on four cores, left 17,695, 6,525, 5,942, 509, 84, 59, 37 and 37 violations in
56 minutes at a peak of 9.1 GB. In the ninth pass, the first that takes the stubborn tiles, memory
rose from 8.1 GB to 19.8 GB in 8 minutes, and the kernel stopped the run at 40% of that pass. On
the 147 µm die global routing ends with no overflow, 25.8% of the routing resources in use and
521 mm of wire, and detailed routing took eight passes (9,747, 2,484, 1,820, 57, 5, 4, 4 and 0
violations) in 36 minutes at a peak of 14.6 GB, so no other large layout can run beside it on a
23 GB machine.

The ACL overflow array (38,848 cells on a 121 µm die) was stopped on `ed7199a` in the first
optimization pass of detailed routing, after a first pass that left 13,660 violations, at 13.4 GB
to keep memory for other runs. The ECMP manager, stopped the same way on that tree, passed later
on four cores.

The ACL bucket bank (a 198 µm die, whose global route had no overflow at 36% use) was stopped on
`7fcfedf` 6 minutes into detailed routing, 30% through its first pass with 5,488 violations open
at 15.2 GB, to keep memory for the full-size capacity run and `make ci` beside it. The ACL engine (a 112 µm
die, whose global route had no overflow at 29% use) was stopped the same way on `7f733c1`, 19
minutes into detailed routing, 90% through its first pass with 10,797 violations open at 11.3 GB.
The ACL bucket bank ran again on `df544f8` on four cores and was killed by the kernel for memory
at 21.6 GB, 80% through its first detailed routing pass with 15,031 violations open, so it does not
fit this machine's 23 GB as one run.
The route engine and the host update unit have not been laid out. The trees `b31c099`, `7fcfedf`
and `7f733c1` differ from `86036e8` only in layout configuration, tests and documents. The large units route one at a time within
the machine's 23 GB, and they came after the units above.

The control unit is laid out in five units (`control`, `command_queue`, `completion_queue`,
`registers` and `error_log`, Synthesis). Four of them pass. The completion queue first stopped in
clock tree synthesis on `86036e8`, when hold repair of its 256 macro write inputs reached the
stock cap of 20% of the instances (321 buffers). Its write data, like the command queue's, comes
straight from its ports. With the cap lifted for every unit with macros
(`syn/pnr/hold_buffers.tcl`) it passes on `b31c099`, whose RTL is that of `86036e8`.

The command queue missed layout in two attempts on the RTL of `86036e8`. Its 23 register files
took 1,024 bits of write data from its ports, whose 20 ps hold budget is well below the 50 ps hold
time of the macros. On `86036e8` hold repair stopped clock tree synthesis at the stock cap (921
buffers) with 26.5 ps left. With the cap lifted on `b31c099`, repair met hold with 2,955 buffers,
and global routing then ended with 6,794 overflows on the 101 µm die, spread over M2 to M7 at 34%
use. The queue now writes its register files from a register of write enable, address and data
inside the unit, which costs one cycle from push to head (architecture, Commits, tokens and
epochs). With it the unit passes on `4379546` in 13 minutes at 5.1 GB.

The source range matcher passes on `7fcfedf` on a 97 µm die, with detailed routing in four
passes (5,717, 527, 263 and 0 violations) at 8.2 GB. Its earlier runs were stopped, once for time
in the first pass and once by the kernel for memory in the third, beside the result stage's
routing at 16.8 GB.

The ACL lookup passes on `86036e8` with the slot request decode and ready select, on a 105 µm die,
with 8.6 ps of hold slack at the fast corner (9.9 ps on `3fb971f` before the change), so its macro
row and its 30 ps margin still leave routing little hold slack to take.

The ACL group passes on `7fcfedf` (the group's RTL is that of `86036e8`) with its link of the
answer chain. Its 3,589 pins first took a 37 µm die with a pin on every track, and detailed
routing there went from 4,432 violations after the first pass to 1 after the twelfth, where it
stayed to the 53rd pass. With its pins two tracks apart on M4 to M7 (`syn/pnr/config.mk`) the die
is 62 µm, and detailed routing ends with no violation in 20 minutes.

The allocator units, the control unit and the ECMP manager first stopped in the flow's first
synthesis step on `7168429`, because the cut-out netlist held `$bwmux` cell instances that slang
cannot read. The overflow array stopped after an hour of synthesis at its 8-entry by 670-bit flop
array (5,360 bits), which the flow refuses as a memory over 4,096 bits. Extraction now lowers those
multiplexers and maps such arrays to flops, and all five allocator units have passed since.

Netlist checks
--------------

`make netlist` checks a synthesized whole-chip netlist, `build/synth/<build>.v` as `make
synth-<build>` writes it (`NETLIST_BUILD`, small by default). The fakeram macros use the models of
`rtl/apl_macros.f`, and the bound checkers are left out because they name RTL signals.

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - Check
     - Simulator
     - Passes when
   * - `make netlist-sim`
     - Verilator, one library per kept module with the cell functions of the ASAP7 Liberty files, linked under the top
     - `RouteChurnTest` of `dv/tests/top/test_top_routes.py` (inserts, replaces and deletes of both families under lookups) passes as on the RTL
   * - `make netlist-reset`
     - Icarus, with the platform's `*RVT*.v` and `empty.v` cell models, all state unknown at start
     - every valid and ready output of the request and result streams, the AXI4 and AXI4-Lite ports, and `irq` is known and low in the last reset cycle and known in every cycle after it. With `m_axis_res_tready` high from cycle 0 and every other input low, `s_axis_req_tready` is first high in cycle D + 1 (1,025 in the small build). Three requests then go in back to back (a route miss of each family and a bad VRF), and each result equals the model's and leaves at the build's latency after its request (44 cycles in the small build, 41 before the long-prefix extension). The run ends 16 cycles after the last result

For `make netlist-sim`, `dv/netlist_split.py` writes each kept module of the netlist to a file of
its own and gives escaped port names (`inject.valid`) plain ones, because Verilator writes the
library wrapper with the names unescaped. `dv/netlist.mk` then builds a static Verilator library
(`--lib-create`) of each module over the wrappers of its children, children first and two at a
time (`NETLIST_JOBS`), and the test links them under the top model. A library is built again only
when its module, a child, the cell functions or a macro model has changed.

A module whose instance does not match the wrapper of a child library must stop the build, because
Verilator would otherwise leave the port open or extend or cut it. The library builds and the top
model therefore make five of Verilator's lint warnings errors: a missing pin (PINMISSING), a pin
that the wrapper does not have (PINNOTFOUND), an empty pin (PINCONNECTEMPTY) and a width mismatch
either way (WIDTHEXPAND, WIDTHTRUNC). The other lint and style warnings stay off, and the remaining
warnings, such as the UNOPTFLAT that the cell functions raise on working logic, stay warnings.
On a copy of the small netlist's libraries, an intake wrapper with a wider `epoch_current` or an extra
input stopped the front end's library on WIDTHEXPAND or PINMISSING, where the earlier options built
it.

Both checks pass on the small netlist of the tree `9692289`, whose credit return leaves out
`rst_n`, made from scratch by `make synth-small SYNTH_JOBS=2` in 12 minutes (1,137,804 cells,
138,651 flops, worst setup slack +706.2 ps, credit bypass +1,551.9 ps). Each run used at most two
cores of the shared machine. Both pass again on `86036e8` (the ACL slot port): the route test with
8,908 lookups after 145 libraries, 30 minutes in all, and the reset check in 7 minutes 21 seconds
with the port open in cycle 1,025 and the three results as before. The earlier runs on the RTL of
`b0ce9e3` passed the route test with
8,913 lookups in 33 minutes of wall time, and the reset check over 200 cycles in 263 s.

.. list-table::
   :header-rows: 1

   * - Check
     - Netlist
     - Build
     - Run
     - Peak memory
     - Result
   * - `make netlist-sim`
     - small, `9692289`
     - the split in 10 s, then 145 libraries in 3,405 s of library runs (9 one at a time, then 136 two at a time in 27 minutes of wall time), then the top model in 22 s
     - 65 s, to 46,844 ns of simulated time
     - 2.6 GB for one library run
     - pass with 8,908 lookups checked, 0 mismatches and 0 cycles of `s_axis_req_tready` low while `m_axis_res_tready` is high. All 145 library logs and the top model are free of the five port errors, and 10 library logs and the top model hold warnings, all of them UNOPTFLAT (541 and 9)
   * - `make netlist-reset`
     - small, `9692289`
     - Icarus compile in 131 s
     - 274 s, of which 211 s for the 1,093 simulated cycles
     - 11.4 GB
     - pass. Every control output is known and low in the last reset cycle and known up to cycle 1,084, `s_axis_req_tready` opens in cycle 1,025, and the three results leave in cycles 1,066 to 1,068 as the model gives them

The checks have not run on the 1/16-scale netlist, because its libraries alone would take about 150
minutes of library runs (the small build's 104 minutes scaled by cell count), after a `make
synth-scale16` of its own. The memory of the Icarus compile (table above) keeps `make
netlist-reset` off a machine that runs a large layout.

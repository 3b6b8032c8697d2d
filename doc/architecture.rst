Antipolo-LPM architecture
=========================

Antipolo-LPM is a route and ACL lookup engine with one clock (360 MHz on ASAP7), one synchronous
active-low reset and a lookup pipeline that takes one request per cycle and, while the result port
is ready, returns every result 44 cycles after its request (41 in a build without the long-prefix
extension). Three update engines change the tables between lookups. They use only the bank cycles
that lookups leave free, and every change that a lookup can observe reaches the pipeline as a single
commit that travels with the lookups. The ports, registers, command formats and statuses are
specified in :doc:`interface`.

.. code-block:: text

     s_axis_req                                                                 m_axis_res
         |                                                                           ^
         v          apl_entry_if                    apl_route_if                     |
    +-----------+    +------------+    +--------------+    +--------------+    +--------+
    | front end |-+->| root stage |--->| walk stages  |--->| result stage |--->| output |
    | intake,   | |  | root,      |    | 1 to 14, one |    | result, ECMP,|    | FIFO   |
    | credits,  | |  | short-A,   |    | node bank    |    | next hop,    |    +--------+
    | epoch,    | |  | short-B    |    | each         |    | merge        |         |
    | ranges    | |  +------------+    +--------------+    +--------------+         |
    +-----------+ |  +------------+    +--------------+      ^   ^   ^   |          |
       |  |  ^ ^  +->| anchor     |--->| extension    |------+   |   |   |          |
       |  |  | |     | probe,     |    | stages 2 to  |          |   |   |          |
       |  |  | |     | stash      |    | 16, one bank |          |   |   |          |
       |  |  | |     +------------+    +--------------+          |   |   |          |
       |  |  | |     +-------------------------------+           |   |   |          |
       |  +--|-|---->| host table, two ways, stash   |-----------+   |   |          |
       |     | |     +-------------------------------+               |   |          |
       +-----|-|---->| ACL key, groups, overflow,    |---------------+   |          |
             | |     | priority, rule table          |  apl_side_if      |          |
             | |     +-------------------------------+                   |          |
             | +------------------- apl_epoch_if (retire) ---------------+          |
             +-------------------------- apl_credit_if (credit return) -------------+

    s_axi ---> command queue ---> dispatcher ---+---> route engine ---+
                                                +---> ACL engine -----+---> commit sequencer,
                                                +---> ECMP manager ---+     epoch unit,
                                                           |                deferred-free queue
                                                           v                   |           |
                                               allocators (apl_alloc_if)       |           |
    s_axi <--- completion queue <----------------------------------------------+           |
                                                             front end <-- apl_token_if ---+

    s_axil <--> registers, error log ---> irq

Every table RAM sits in a table bank (``apl_table_bank``) that gives the lookup pipeline a
fixed-timing port (``apl_lookup_if``) and the owning engine a maintenance port
(``apl_maint_if``).

Units and interfaces
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Unit
     - Function
     - Interfaces
   * - Request front end
     - Intake register, output credits, epoch stamp and per-epoch counters, commit token
       injection, source and destination port range matchers, range-table copy on commit
     - ``apl_entry_if`` source, ``apl_token_if`` entry, ``apl_credit_if`` sink, ``apl_epoch_if``
       counter
   * - Root stage
     - Reads root block, short-A and short-B
     - ``apl_entry_if`` sink, three ``apl_lookup_if`` stage ports
   * - Walk stage (14 instances)
     - Reads one node bank, carries the best result forward
     - ``apl_lookup_if`` stage port, ``apl_route_if`` source at stage 14
   * - Anchor probe
     - Hashes the VRF and upper 64 address bits, reads both anchor ways, compares with the anchor
       stash, takes the inline compare or the first extension node's step
     - ``apl_entry_if`` sink, two ``apl_lookup_if`` stage ports
   * - Extension stage (15 instances)
     - Reads one extension bank, carries the long-prefix best match forward
     - ``apl_lookup_if`` stage port, ``apl_route_if`` extension source at stage 16
   * - Result stage
     - Picks the host, long-prefix or walk route, reads result table, group descriptors, bucket
       pool and next-hop table, merges the outcome, retires the epoch count, pushes the output
       FIFO
     - ``apl_route_if`` sink, ``apl_side_if`` merge, four ``apl_lookup_if`` stage ports,
       ``apl_epoch_if`` retire source, ``apl_credit_if`` source
   * - IPv6 host table
     - Hashes, reads two ways, compares with the stash
     - ``apl_side_if`` host source, two ``apl_lookup_if`` stage ports
   * - ACL groups
     - Builds the key, hashes it per group, reads and compares the bucket tables, compares the
       overflow array, resolves priority, reads the rule table
     - ``apl_side_if`` ACL source, ``apl_lookup_if`` per bucket table and for the rule table,
       ``apl_acl_slot_if`` bank side, ``apl_maint_if`` bank for the rule table
   * - Route engine
     - Route insert, replace and delete, host and anchor table updates, audits of its tables
     - ``apl_command_if`` engine, ``apl_maint_if`` engine per table, ``apl_alloc_if`` client for
       30 allocators, ``apl_commit_if`` engine
   * - ACL engine
     - Rule insert and delete, group patterns, range tables, audits of its tables
     - ``apl_command_if`` engine, ``apl_acl_slot_if`` engine for the bucket tables and overflow
       array, ``apl_maint_if`` engine for the rule table, ``apl_commit_if`` engine
   * - ECMP manager
     - Next-hop writes, group and member commands, audits of its tables
     - ``apl_command_if`` engine, ``apl_maint_if`` engine per table, ``apl_alloc_if`` client for
       the bucket pool, ``apl_commit_if`` engine
   * - Allocators
     - Buddy allocation and free for node banks, extension banks, result table and bucket pool
     - ``apl_alloc_if`` allocator
   * - Commit sequencer and epoch unit
     - Grants commits in queue order, injects tokens, posts completions, keeps the deferred-free
       queue
     - ``apl_commit_if`` sequencer, ``apl_token_if`` sequencer, ``apl_epoch_if`` observer
   * - Control
     - AXI4 command and completion queues, dispatcher, AXI4-Lite registers, error log, interrupt
     - ``apl_command_if`` dispatcher for each engine, flat ports of ``apl_top``

Every bank also drives an error sideband (``apl_bank_error_t``) to the error log and an
``init_done`` flag.

Among the shared modules, ``apl_skid`` is a two-entry skid buffer with a registered ``in_ready``
that passes one transfer per cycle at full rate and is emptied by reset. The banks built with
``MAINT_REGISTER``, the ACL engine's sequencer, the commit sequencer and the dispatcher use it.

Lookup pipeline
---------------

Cycle 0 is the intake register, the cycle after the request handshake on ``s_axis_req``. Every
table step takes two cycles. A bank latches its address at the end of its read cycle c, the
corrected data is registered at the end of c+1, and in cycle c+2 the stage logic selects bitmap
bits, counts them, adds the base and drives the next bank's address in that same cycle. Each table
is read by a lookup at most once, in a fixed cycle. The walk of prefixes up to /64 and the
extension walk of IPv6 prefixes from /65 to /127 run side by side and meet at the result read.

.. list-table::
   :header-rows: 1
   :widths: 34 12 16 38

   * - Table or step
     - Read cycle
     - Extension depth 0
     - Read by
   * - Root block, short-A, short-B
     - 0
     - 0
     - every lookup with a good VRF
   * - Source and destination range matchers (flops)
     - 0
     - 0
     - every lookup
   * - Anchor ways 0 and 1
     - 0
     - absent
     - IPv6 lookups with a good VRF
   * - Anchor stash (flops)
     - 2
     - absent
     - IPv6 lookups with a good VRF
   * - Node bank s (s = 1 to 14)
     - 2s
     - 2s
     - lookups whose walk reaches stage s
   * - Extension bank k (k = 2 to 16)
     - 2k - 1
     - absent
     - lookups whose extension walk reaches stage k
   * - ACL bucket tables, all groups
     - 29
     - 26
     - every lookup
   * - Host table ways 0 and 1
     - 29
     - 26
     - IPv6 lookups with a good VRF
   * - ACL overflow array (flops)
     - 30
     - 27
     - every lookup
   * - Host stash (flops)
     - 31
     - 28
     - IPv6 lookups with a good VRF
   * - Result table
     - 33
     - 30
     - lookups with an extension trie match or a walk match, and no host or inline hit
   * - ECMP group descriptor
     - 35
     - 32
     - lookups whose route is a group
   * - Rule table
     - 37
     - 34
     - lookups with an ACL hit
   * - ECMP bucket pool
     - 37
     - 34
     - lookups whose group is valid
   * - Next-hop table
     - 39
     - 36
     - lookups with a selected next-hop index in range
   * - Merge
     - 41
     - 38
     - none
   * - Output FIFO push
     - 42
     - 39
     - none

The anchor probe hashes the VRF and the upper 64 address bits from the intake register and reads
both anchor ways in cycle 0. In cycle 2 it compares the eight corrected way entries and the eight
stash entries with them and registers the matching entry. In cycle 3 it makes the inline compare,
or the step of the first extension node, which drives the address of extension bank 2 in the same
cycle. The probe therefore takes one cycle more than a walk step, and the extension walk ends in
cycle 33, three cycles after the walk. The walk unit holds its result for those three cycles.

The range matchers select their labels in cycle 1, and the ACL key is complete in cycle 2. Its
hashes are formed in cycle 28, and the bucket candidates are resolved by priority in cycles 31
to 36. The host hash is formed in cycle 2, and the host result reaches the result stage in cycle
33. Cycle 39 is the last table read, and a lookup leaves its epoch count there.

The cycles in this document are those of a build with the extension. A build with extension depth
0 has no anchor probe and no extension stages, and its walk result goes to the result table in
cycle 30. The ACL and host table steps from the reads of their key delays on, and every step from
the result read on, then come three cycles earlier, as the third column shows. The package derives
every one of these cycles from the step length and the extension depth (``ResultReadCycle``,
``HostWayReadCycle``, ``LastReadCycle`` and ``LookupLatency`` in ``apl_pkg``), and the delay
register files are sized from them.

The latency budget, from the request handshake to the first cycle of the result on
``m_axis_res`` with an empty FIFO, is the sum below (``LookupLatency`` in ``apl_pkg``).

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Step
     - Cycles
   * - Handshake to intake register
     - 1
   * - Anchor probe
     - 3
   * - Extension stages 2 to 16
     - 30
   * - Result table
     - 2
   * - ECMP group and bucket
     - 4
   * - Next-hop table
     - 2
   * - Merge and output register
     - 2
   * - Total
     - 44

The root stage and walk stages 1 to 14 take 30 cycles beside the probe and the extension stages, so
a build with extension depth 0 has a latency of 41 cycles. Both families take the same time, because
an IPv4 lookup passes stages 7 to 14 and the extension without reading them. A bank is free in a
cycle that its owner has not reserved for a read or a commit (see Table bank). The host ways and the
ACL bucket and rule tables reserve exactly the cycles they read, because the read is decided a
cycle or more ahead. A walk or extension bank is reserved for every lookup that read the bank
before it (the root for node bank 1, the anchor ways for the first extension bank), unless that
bank is the last of the lookup's family, because only the node word tells whether the walk goes
on. A walk that ends early therefore still takes one bank past its end. The root and short
banks, the anchor ways and the result-stage banks are not reserved. They are free when the lookup
at their read cycle is absent or does not need them (a bad VRF, a route that is not a group at the
ECMP banks, a host hit or an inline hit at the result table). Update writes, audit reads,
scrubbing, error injection and init use only free cycles.

Only a present lookup or a token reserves or uses a slot, so with requests on 83% of cycles every
bank keeps at least 17% of its cycles free for maintenance. The shares below are reasoned from the
reservation rule for the worst case, in which every lookup walks as far as its family allows, and
have not been measured.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Banks
     - Free on IPv4 load
     - Free on IPv6 load
   * - Root, short A, short B, node banks 1 to 6
     - 17%
     - 17%
   * - Node banks 7 to 14
     - 100%
     - 17%
   * - Host ways, anchor ways, extension banks
     - 100%
     - 17%
   * - ACL bucket and rule tables, result-stage banks
     - 17%
     - 17%

Results leave in request order through a 64-entry output FIFO, the smallest power of two that is
at least the latency plus 8. The front end holds one credit per free FIFO entry, takes one for
each accepted request and gets it back in the cycle its result leaves, so backpressure on
``m_axis_res`` stops intake and no lookup in flight is ever lost. Request tready is the registered
credit check OR a result leaving the FIFO in that cycle. A lookup taken on a leaving result's
credit uses that credit, which the count adds and removes in the same cycle. The credit return is
not gated by reset, and the intake reloads its count and holds request tready low while ``rst_n``
is low, so a result at the FIFO head in the first reset cycle is not counted. Every credit not
held belongs to a lookup in flight (at most 43, the latency less one) or a result in the FIFO, so
with no credit held the FIFO holds at least 21 results and one leaves in any cycle the output is
ready. The request port is therefore ready in every cycle the output is ready, and
``apl_flow_chk`` asserts both facts on the top level.

Tables
------

Depths
~~~~~~

The table id is the number used by commit tokens, audit commands, error injection and the error
log. The 1/16-scale build divides the VRF count and every depth by 16 (the bucket pool follows
its group count), and the small build sets each parameter near the low end of its range.

.. list-table::
   :header-rows: 1
   :widths: 26 10 18 16 12 18

   * - Table
     - Id
     - Default
     - 1/16 scale
     - Small
     - Word bits (default)
   * - Root block (VRFs x 512)
     - 0
     - 131,072
     - 8,192
     - 1,024
     - 18
   * - Short-A (VRFs x 2)
     - 1
     - 512
     - 32
     - 4
     - 33
   * - Short-B (VRFs x 32)
     - 2
     - 8,192
     - 512
     - 64
     - 33
   * - Node banks 1 to 4
     - 3 to 6
     - 16,384 each
     - 1,024 each
     - 64 each
     - 66
   * - Node bank 5
     - 7
     - 131,072
     - 8,192
     - 64
     - 66
   * - Node bank 6
     - 8
     - 32,768
     - 2,048
     - 64
     - 66
   * - Node banks 7 to 10
     - 9 to 12
     - 16,384 each
     - 1,024 each
     - 64 each
     - 66
   * - Node bank 11
     - 13
     - 32,768
     - 2,048
     - 64
     - 66
   * - Node banks 12 to 14
     - 14 to 16
     - 16,384 each
     - 1,024 each
     - 64 each
     - 66
   * - Result table
     - 17
     - 262,144
     - 16,384
     - 512
     - 17
   * - Host table way 0, way 1 (buckets)
     - 18, 19
     - 2,048 each
     - 128 each
     - 16 each
     - 624
   * - ECMP group descriptors
     - 20
     - 4,096
     - 256
     - 16
     - 29
   * - ECMP bucket pool ((groups + 8) x 32)
     - 21
     - 131,328
     - 8,448
     - 768
     - 128
   * - Next-hop table
     - 22
     - 65,536
     - 4,096
     - 256
     - 35
   * - ACL rule table
     - 23
     - 8,192
     - 512
     - 64
     - 63
   * - ACL bucket tables (group g, table t)
     - 24 + 2g + t
     - 8 x 2 x 512
     - 8 x 2 x 32
     - 2 x 2 x 8
     - 2,680
   * - Source, destination range tables (flops)
     - 40, 41
     - 64 each
     - 64 each
     - 64 each
     - 33
   * - ACL overflow array (flops)
     - 42
     - 128
     - 8
     - 8
     - 670
   * - Host stash (flops)
     - 43
     - 8
     - 8
     - 8
     - 156
   * - Anchor way 0, way 1 (buckets)
     - 44, 45
     - 2,048 each
     - 128 each
     - 16 each
     - 652
   * - Anchor stash (flops)
     - 46
     - 8
     - 8
     - 8
     - 163
   * - Extension bank k (k = 2 to 16)
     - 45 + k
     - 4,096 each
     - 256 each
     - 64 each
     - 66

The largest ECMP group has 256 buckets in the default and 1/16-scale builds and 64 in the small
build. The bucket pool holds every group at 256 buckets plus eight spare groups, so buddy
fragmentation can never stop a group of either size from being created. A build with extension
depth 0 contains none of tables 44 to 61.

Node bank sizing
~~~~~~~~~~~~~~~~

The node bank and result table depths of the default build are 16 times those of the 1/16-scale
build, and those were set from the generated data-center mix that the capacity test inserts (8,192
IPv4 and 2,048 IPv6 prefixes in four VRFs). The 612 IPv6 /128 routes of the mix go to the host
table and take no node or result entry. The demand of a bank is the sum of
the mix's arrays in that bank, each rounded up to its buddy block, plus the reserve and one block
of the largest class for the path that an update has in flight. Each depth is the smallest power
of two that is at least 1.4 times the demand, and no node bank is smaller than 1,024 words at 1/16
scale, so that a mix with more first bytes or more /32 blocks still finds room. The node banks
hold 23,552 words at 1/16 scale. The arrays and demands below are printed by
``test_dc_prefix_mix_demand`` in ``dv/tests/top/test_top_routes.py``, which ``make test`` runs,
on the tree of ``27e9868``.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Bank at 1/16 scale
     - Mix arrays (words)
     - Demand (words)
     - Depth
   * - Node banks 1 to 3
     - 35, 83, 39
     - 67, 115, 71
     - 1,024 each
   * - Node bank 4
     - 489
     - 521
     - 1,024
   * - Node bank 5
     - 5,497
     - 5,529
     - 8,192
   * - Node bank 6
     - 928
     - 960
     - 2,048
   * - Node banks 7 to 10
     - 10, 9, 42, 73
     - 42, 41, 74, 105
     - 1,024 each
   * - Node bank 11
     - 772
     - 804
     - 2,048
   * - Node banks 12 to 14
     - 311, 381, 461
     - 343, 413, 493
     - 1,024 each
   * - Result table
     - 10,129
     - 10,193
     - 16,384

Every IPv6 /48 of the mix takes its own node in bank 11, and the /48s are numbered in runs, so
most of their arrays have 16 nodes. This makes bank 11 the largest of the IPv6 banks.

The full-size mix of the same generator spreads 131,072 IPv4 and 32,768 IPv6 prefixes over all
256 VRFs. The four VRFs of the 1/16-scale mix keep 40% of the routes, and the other 252 share the
rest equally, so the default build also holds 252 small tenant tries. ``make capacity-full``
inserts that mix into the default build (verification plan, Full-size capacity).

Long prefixes make up 11% of the mix's IPv6 prefixes below /128. Six parts in eleven are /127 links
that each take a /64 of their own, three are /127 and /126 links numbered in order from shared /64s
(64 links to a /64), and two are /80 and /96 prefixes inside the subnets. A /64 with one long prefix
keeps it in its anchor entry and takes no extension node and no result entry, so only /64s with two
or more long prefixes use the extension banks. Every /64 with a long prefix takes one anchor entry,
so the anchor ways are sized as if a quarter of the IPv6 target were one-/127 links. The default
build has 16,392 anchor places (2 x 2,048 x 4 + 8) for 32K IPv6 prefixes and the 1/16-scale build
1,032 for 2K, so that share keeps the cuckoo load near 50%. The extension depth of the presets is a
starting point, which the capacity runs set as they set the node banks.

Build parameters
~~~~~~~~~~~~~~~~

A file list picks a preset with one define (``APL_BUILD_SMALL``, ``APL_BUILD_SCALE16``, or none for
the default build). You can override any parameter of the preset with a define of your own, in the
file list or on the tool command line. Each override must be given to every tool that reads the
sources, and the ``BUILD_`` registers report the values that were built.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Define
     - Parameter
     - Range
   * - ``APL_VRF_COUNT``
     - VRF count
     - 1 to 1,024
   * - ``APL_NODE_DEPTH``
     - depth of every node bank
     - power of two, 32 to 131,072
   * - ``APL_NODE_DEPTH_1`` to ``APL_NODE_DEPTH_14``
     - depth of one node bank, ahead of ``APL_NODE_DEPTH``
     - power of two, 32 to 131,072
   * - ``APL_EXT_DEPTH``
     - depth of every extension bank, 0 for a build without the anchor table and the extension
     - 0, or a power of two from 32 to 131,072
   * - ``APL_ACL_GROUPS``
     - ACL group count
     - 2 to 8
   * - ``APL_ECMP_MAX_BUCKETS``
     - buckets of the largest ECMP group
     - 64 or 256
   * - ``APL_RESULT_DEPTH``, ``APL_HOST_BUCKETS``, ``APL_ANCHOR_BUCKETS``, ``APL_NEXT_HOP_DEPTH``,
       ``APL_ECMP_GROUPS``, ``APL_ACL_BUCKETS``, ``APL_ACL_RULES``, ``APL_ACL_OVERFLOW``
     - the other depths in the table above
     - power of two, built only at the preset values

A node or extension bank needs at least two blocks of 16 nodes, one of which is the reserve. The
node pointer width N is taken over the node banks and the extension banks together (see Word
formats), so the extension banks may be deeper than every node bank. A build with extension depth 0
has no anchor table and no extension, and its route commands for IPv6 lengths 65 to 127 complete
with UNSUPPORTED_LENGTH. With 1,024 VRFs every value of the request's VRF field is a valid VRF, so
no lookup or command gets the bad-VRF outcome. Two builds sit at the ends of the ranges. Both start
from the small preset, and both run in lint, elaboration and a short top-level test (the max build's
only with ``-m long``, because its init sweep lasts 524,288 cycles).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Build
     - Overrides
   * - ``min`` (``rtl/apl_min.f``)
     - 1 VRF, every node bank 32 deep, extension depth 0 (ACL groups 2 and 64 ECMP buckets come
       from the preset)
   * - ``max`` (``rtl/apl_max.f``)
     - 1,024 VRFs, node bank 14 at 131,072, 8 ACL groups, 256 ECMP buckets

Word formats
~~~~~~~~~~~~

Pointer widths depend on the build. N is the node pointer width, set by the deepest node or
extension bank, R the result pointer width and P the bucket-pool pointer width.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Width
     - Default
     - 1/16 scale
     - Small
   * - N (``NodePtrWidth``)
     - 17
     - 13
     - 6
   * - R (``ResultPtrWidth``)
     - 18
     - 14
     - 9
   * - P (``PoolPtrWidth``)
     - 18
     - 14
     - 10

Fields are listed from bit 0 upwards. The structs named here are in ``apl_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Word
     - Fields
   * - Root (``apl_root_word_t``)
     - child [N-1:0] (stage-1 node address), valid [N]
   * - Short-A, short-B (``apl_short_word_t``)
     - internal [14:0], result_base [14+R:15]
   * - Node (``apl_node_word_t``)
     - internal [14:0], external [30:15], child_base [30+N:31], result_base [30+N+R:31+N]
   * - Result entry (``apl_route_word_t``)
     - index [15:0], kind [16] (0 next hop, 1 ECMP group)
   * - Group descriptor (``apl_group_word_t``)
     - valid [0], wide [1] (1 for 256 buckets, 0 for 64), members [10:2], bucket_base [10+P:11]
   * - Bucket pool (``apl_bucket_word_t``)
     - lane i (i = 0 to 7) in [16i+15:16i] holds the next-hop index of one bucket
   * - Next hop (``apl_next_hop_word_t``)
     - valid [0], action [2:1], data [34:3]
   * - Rule table
     - action [1:0], redirect [17:2], policer [29:18], policer_valid [30], counter [44:31],
       counter_valid [45] (the ``apl_acl_action_t`` layout), location [61:46], valid [62]
   * - Rule location
     - in a group: slot [1:0], bucket [10:2], table [11], group [14:12], bit 15 clear. In the
       overflow array: index [6:0], bits [14:7] clear, bit 15 set
   * - ACL slot (bucket tables and overflow entry)
     - value [319:0], mask [639:320], priority [655:640], rule_id [668:656], valid [669]. A
       bucket word holds slot s in [670s+669:670s], s = 0 to 3
   * - Host entry (ways and stash)
     - route [16:0] (result entry format), address [144:17], vrf [154:145], valid [155]. A host
       bucket word holds entry e in [156e+155:156e], e = 0 to 3
   * - Anchor entry (``apl_anchor_entry_t``, ways and stash)
     - payload [86:0], upper [150:87] (address bits [127:64]), vrf [160:151], form [161] (0 inline,
       1 trie), valid [162]. An anchor bucket word holds entry e in [163e+162:163e], e = 0 to 3
   * - Inline payload (``apl_anchor_inline_t``)
     - route [16:0] (result entry format), low [79:17] (address bits [63:1], zero beyond the
       length), length [86:80] (65 to 127)
   * - Trie payload
     - the first extension node in the node word format from bit 0, zero above it
   * - Extension node (banks 2 to 16)
     - node word format, child_base in the next extension bank and below the extension depth
   * - Range entry (``apl_range_entry_t``)
     - labels [15:0], boundary [31:16], valid [32]

Init writes zero to every word, and zero is the empty value of every table: no route, no child, no
anchor, an invalid group, an invalid next hop, an empty slot.

Route trie
----------

Routes of one VRF and family form a tree bitmap with stride 4 below a direct root. The walk key is
the destination address with IPv4 addresses placed at the top (key[127:96] = dst_addr[31:0] and
key[95:0] = 0), and nibble n is key[127-4n:124-4n] for n = 0 to 31. Within a nibble v, a prefix
of relative length l (0 to 3) sits at internal bitmap position (2^l - 1) + (v >> (4 - l)). Bit 0
holds l = 0, bits 1 and 2 hold l = 1, bits 3 to 6 hold l = 2 and bits 7 to 14 hold l = 3.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Structure
     - Address
     - Contents
   * - Short-A
     - {vrf, family}
     - prefixes /0 to /3 on nibble 0, and their result base
   * - Short-B
     - {vrf, family, nibble 0}
     - prefixes /4 to /7 on nibble 1, and their result base
   * - Root block
     - {vrf, family, nibble 0, nibble 1}
     - valid, address of one stage-1 node in node bank 1
   * - Stage-s node
     - in node bank s
     - prefixes /(4s+4) to /(4s+7) on nibble s+1 (internal), children on nibble s+1 (external)
   * - Last-stage node (stage 6 for IPv4, 14 for IPv6)
     - in node bank 6 or 14
     - external bit v marks the full-length prefix (/32 or /64) ending in nibble v
   * - Result array
     - result_base in the result table
     - internal positions first, then last-stage external positions, in bit order

The VRF field in these addresses is VrfWidth bits wide, so the root block needs VRFs x 512 words
and no multiply for VRF counts that are not powers of two. A stage-s node with external[v] set and
s below the family's last stage has a child in node bank s+1 at child_base +
popcount(external[v-1:0]). An internal match at position p gives result result_base +
popcount(internal[p-1:0]), and a last-stage external match at v gives result_base +
popcount(internal) + popcount(external[v-1:0]).

The walk reads short-A, short-B and the root word in cycle 0. Within a node the longest match wins
(l = 3 down to 0), and a last-stage external match beats the internal ones. Short-B beats
short-A, and each deeper node's match replaces the best result so far. The walk ends, and reads no
deeper bank, when the root word is not valid, when the nibble's external bit is clear, or after
the last stage. A lookup with vrf at or above the VRF count reads no route table at all.

The children of a node form one array of 1 to 16 nodes, and its results one array of 1 to 31
entries, each placed in an allocator block of the next power of two. The route engine removes a
node that holds no result and no child, and it clears a root word whose node is removed. No prefix
is ever expanded, so deleting a prefix re-exposes the covering route with no further work. IPv6
/128 routes live only in the host table, and IPv6 prefixes of 65 to 127 bits in the anchor table
and its extension trie.

Long prefixes
~~~~~~~~~~~~~

An IPv6 prefix of 65 to 127 bits (a long prefix) has exact upper 64 bits, so it belongs to one /64
of one VRF. The anchor table holds one entry for every /64 that has at least one long prefix,
keyed by the VRF and address bits [127:64]. It is built like the host table, with two ways of
four-entry buckets and an 8-entry stash in flops. Way 0 is indexed by the CRC-32 hash and way 1 by
the CRC-32C hash of {vrf, address[127:64]} (defined in :doc:`interface`). An anchor entry has one
of two forms.

* Inline, while its /64 holds exactly one long prefix. The entry holds the prefix's length, its
  address bits [63:1] and its route word, and it uses no extension node and no result entry.
* Trie, while its /64 holds two or more. The entry holds the first node of an extension trie, in
  the node word format, in place of a pointer.

The extension trie continues the stride-4 tree bitmap below the /64. The first node covers /64
to /67 on nibble 16 (address bits [63:60]), and its internal bit 0 is never set, because a /64
stays in the walk. Extension bank k holds the stage-k nodes for k = 2 to 16.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Structure
     - Address
     - Contents
   * - Anchor entry
     - a home bucket in way 0 or 1, or the stash
     - inline, one long prefix and its route. Trie, the first node with prefixes /65 to /67 on
       nibble 16 and children on nibble 16
   * - Extension stage-k node (k = 2 to 15)
     - in extension bank k
     - prefixes /(60+4k) to /(63+4k) on nibble 15+k (internal), children on nibble 15+k
       (external)
   * - Stage-16 node
     - in extension bank 16
     - prefixes /124 to /127 on nibble 31, no children
   * - Result array
     - result_base in the result table
     - internal positions, in bit order

Children and results are addressed as in the walk. The first node's child for nibble value v is
in extension bank 2 at child_base + popcount(external[v-1:0]), a stage-k node's child is in bank
k+1, and an internal match at position p gives result result_base + popcount(internal[p-1:0]). The
external bitmap of a stage-16 node is never set, because /128 routes stay in the host table, so a
result array holds internal positions only. The children and results of extension nodes take
blocks of the same sizes as the walk's, from the extension bank allocators and the result table
allocator.

An IPv6 lookup with a good VRF compares the entries of both anchor home buckets and the stash with
its VRF and address bits [127:64]. A /64 is held in two places only while a cuckoo move copies its
entry, and both copies are then equal, so the lowest match wins (way 0 slots, then way 1, then the
stash). An inline entry of length L matches when address bits [63:128-L] equal its low bits
[62:127-L], and the match carries the entry's route. A trie entry's first node is stepped in cycle
3, and the extension stages then walk the low 64 address bits as the walk stages do. They carry
their own best match, and a deeper match replaces it. The extension walk ends at a clear external
bit or after stage 16. A lookup without an anchor match carries no long-prefix match.

At the result read, a host hit beats a long-prefix match, which beats the walk's match. Each
source holds only longer prefixes than the next, so the lookup gets its longest matching prefix.
After a host hit or an inline hit the route word is already known and the result table is not
read. Otherwise the result table is read at the extension's result pointer, or at the walk's when
the extension has none. Deleting a long prefix re-exposes the next shorter long prefix under the
same /64, or the walk's best match when there is none.

A token for table 44 or 45 commits that anchor way in cycle 0, a token for table 46 commits the
stash in cycle 2, and a token for extension bank k commits it at the bank's read cycle. A
double-bit error in either anchor way word sets the lookup's ECC flag whatever the compare gives,
and one in an extension node sets the flag and ends the extension walk. Both are logged with the
word's table id and address.

The anchor ways and the extension banks are table banks like the node banks, with SECDED, scrub,
error injection, init and audit. The anchor stash is built like the host stash, in flops without
check bits that reset clears, and an audit can read it but not write it. Every IPv6 lookup compares
every stash entry, so a double-bit error in a stash entry with check bits would trap every IPv6
lookup until reset. An anchor entry spans lanes of its bucket word and holds pointers that
software cannot rebuild, so an audit write or repair of an anchor way word clears all four of its
entries (see Repair).

Route updates
~~~~~~~~~~~~~

An insert or delete reads the path from the root in free cycles and finds the highest word that
has to change (a root, short or node word). Below that word it writes new child arrays and a new
result array bottom up into fresh blocks, copying unchanged sibling nodes (which keep their own
subtrees). It then commits the one changed word in place. The arrays it replaced go to deferred
free, never the subtrees their nodes point to. A route command on a prefix of up to 64 bits
allocates at most one block from each allocator and unlinks at most 15 blocks. A replace rewrites
the one result entry in place and allocates nothing.

Long-prefix updates
~~~~~~~~~~~~~~~~~~~

The route engine handles a long prefix as it handles a short one, with the anchor entry in the
role of the root word. A command first looks up the anchor entry of its /64 in both home buckets
and the anchor stash, and the matching entry decides EXISTS and NOT_FOUND. The lookup, the
placement of a new entry and every write of the anchor table are made by a second instance of the
host table's update unit (``apl_host_update``), which the route control drives a step at a time
and which uses the shared planner and mover. A new anchor entry is therefore placed by the
procedure given under Host table updates (a free slot, a chain of up to 8 make-before-break moves
planned by reads before any write, or the stash), and its final write is the commit.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Command and anchor entry
     - Writes before the commit
     - Commit
   * - Insert, no anchor entry
     - cuckoo moves of other anchor entries, if the placement needs them
     - the new inline entry in its bucket or stash entry
   * - Insert, inline entry of another prefix
     - the extension nodes of both prefixes and their result block, into fresh blocks
     - the anchor entry in place, in trie form
   * - Insert or delete, trie entry, two or more prefixes left
     - the changed path, copy-on-write as in the walk
     - the highest changed extension node, or the anchor entry in place when the first node
       changes
   * - Delete, trie entry, one prefix left
     - none
     - the anchor entry in place, inline with the remaining prefix
   * - Delete, inline entry of this prefix
     - none
     - the anchor entry, cleared
   * - Replace, inline entry
     - none
     - the anchor entry in place, with the new route
   * - Replace, trie entry
     - none
     - the result entry in place

An insert that finds no place for a new anchor entry completes with TABLE_FULL and changes nothing.

The change to trie form (``apl_route_pair``) builds both prefixes' paths below the first node. Down
to the level where the two paths part, or where the shorter prefix ends, each extension bank takes
one block with the one shared node. Below it, a bank in which both prefixes have a node takes one
block of two, the node with the lower nibble at the parting level first. At the level just below
the parting the two nodes form the child array of the parting node, and deeper down each node is
an array of its own, so a later command can free either half alone. A bank that only one prefix
reaches takes a block of one node. The two route words share one result block of two entries in
the same way, as one array when both prefixes sit in the same node and as two one-entry arrays
otherwise.

A delete that leaves one prefix in a trie rewrites the anchor entry inline with that prefix
(``apl_route_collapse``). The engine finds the prefix by following the one populated path from the
deleted prefix's path, which takes at most 15 node reads and one result read, and its commit files
every array of the trie, the deleted prefix's path arrays with their own size classes and the
other prefix's one-node and one-entry arrays. A delete of the prefix that an inline entry holds
clears the entry.

A long-prefix command allocates at most one block from each allocator. It unlinks at most 16
blocks, apart from the change back to inline form, which unlinks the whole trie, at most 31 blocks.
A long-prefix delete takes no new anchor place, and like a walk delete it may take an allocator
reserve, so it never fails for space. It restores the reserve as described under Reserve.

The placement, rewrite or clearing of an inline entry and the change to trie form unlink no block,
so they file no free and do not advance the epoch. A later insert can reuse a cleared slot for the
reason given for the host table under Host table updates, with the anchor ways read in cycle 0 and
the stash compared in cycle 2. An uncorrectable word found by a long-prefix command ends it with
ECC_ERROR, and no lookup sees a change. Moves that a placement has already made are kept, as in
the host table. The route engine also serves the audits of tables 44 to 61 in queue order, those
of the anchor ways and stash through the same unit.

ACL
---

Key
~~~

The ACL key (``apl_acl_key_t``) is 320 bits. IPv4 addresses sit in the low 32 bits of their
fields, and the front end clears the upper 96 bits for IPv4.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Field
     - Bits
     - Source
   * - family
     - [0]
     - request family
   * - vrf
     - [10:1]
     - request vrf, all 10 bits
   * - src_addr
     - [138:11]
     - request source address
   * - dst_addr
     - [266:139]
     - request destination address
   * - protocol
     - [274:267]
     - request protocol
   * - dscp
     - [280:275]
     - request DSCP
   * - tcp_flags
     - [286:281]
     - request TCP flags, FIN in bit 281
   * - ingress_port
     - [287]
     - request ingress port
   * - src_labels
     - [303:288]
     - source-port range matcher
   * - dst_labels
     - [319:304]
     - destination-port range matcher

Range matchers
~~~~~~~~~~~~~~

Each port field has a range matcher built as the range-addressable lookup table of the CLNS
memory-reduction paper (Section III.A and its Fig. 3). Only the region boundaries are
stored, the port is compared against all of them in parallel, and the region is encoded. The table
holds 64 entries of valid, a 16-bit boundary and a 16-bit label mask. The region is the
highest-numbered valid entry whose boundary is at most the port, and its label mask goes into the
key. A port below every valid boundary gets the mask zero. A rule requires label r by setting bit
r in both its mask and its value.

Each matcher keeps an active copy, which lookups compare in cycle 0, and a shadow copy, which range
writes change. A range swap is a commit, and the front end copies the shadow into the active copy
while the token is in the intake register. In that cycle it raises ``range_swapped`` to the ACL
engine. Both copies then hold the same entries, so later writes start from the active set. Both
copies reset to all entries invalid.

Groups and priority
~~~~~~~~~~~~~~~~~~~

Each of the G groups (2 to 8) has a 320-bit mask pattern, reset to zero, and two bucket tables.
Table 0 of group g is addressed by the CRC-32 hash of the key ANDed with the group's pattern, and
table 1 by the CRC-32C hash (both defined in :doc:`interface`). A bucket holds four slots. A rule
may join a group only if its mask covers the pattern ((mask AND pattern) = pattern). A rule matches
when the key ANDed with its mask equals its value, and the engine stores the value already ANDed
with the mask. All 2G bucket tables are read in cycle 29, and the overflow array (up to 128 entries
in flops) is compared in cycle 30. A bucket bank corrects and compares in the cycle after its read
and registers only each slot's match bit, priority and rule ID, never the 2,680-bit word.

Among the matching slots the winner has the lowest priority value, and on equal priority the
lowest rule ID. Its rule ID reads the rule table in cycle 37 for the action (permit, deny,
redirect with a next-hop index, or trap, plus optional policer and counter indices). Lookups use
the action bits whatever the rule table entry's valid bit says. A lookup with no match takes the
default action from a register.

Lookup path
~~~~~~~~~~~

``apl_acl_lookup`` takes the key, its valid bit and the token from the front end in cycle 2 and
drives ``side.acl`` in cycle 39, where the next-hop step samples it. The units and their cycles
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Module
     - Cycles
     - Function
   * - ``apl_acl_lookup``
     - 2 to 39
     - Delays the key in a 32-word register file (written in cycle 2, read back in cycle 27) and
       the valid bits and tokens in flops, reads the rule table, drives the result
   * - ``apl_acl_group`` (one per group)
     - 28
     - Holds the pattern and registers both bucket indices, CRC-32 and CRC-32C of the masked key
   * - ``apl_acl_bucket_table`` (two per group)
     - 29, 30
     - Reads its bank in cycle 29, compares the four corrected slots with the key in cycle 30
   * - ``apl_acl_overflow``
     - 30
     - Compares every overflow entry with the key, serves the overflow maintenance port
   * - ``apl_acl_priority``
     - 31 to 36
     - Keeps the best of each four candidates per cycle, six stages for up to 4,096 candidates

The bucket banks are built with ``EARLY_SLOT`` set, so the corrected word reaches the compare in the
cycle after the read without a register. That cycle holds the RAM output (about 220 ps), the SECDED
correction of a 112-bit lane (a syndrome tree of about eight XOR levels, the syndrome decode and the
correcting XOR) and the masked compare (an AND, an XOR and an OR tree over 320 bits, about nine
two-input levels), roughly 25 gate levels in all. The bank and the compare are separate layout
units, so ``make synth-units`` times this path only against their port budgets. The linked
1/16-scale chip (``make synth``, ``synth-scale16``, on the RTL of ``39d2ce0``) times it whole at the
slow corner, and no path there that crosses a unit port has less than +771.5 ps of slack. Should it
grow past the period, the compare can move into a second cycle and one priority stage can be
dropped, which keeps the latency.

The candidates are ordered by {priority, rule ID} as one 29-bit number. Each priority stage
compares two pairs and then the two winners, so two comparator levels sit in each cycle. A
rule that appears twice during a cuckoo move gives two equal candidates, and either one yields the
same result.

A double-bit error in either bucket word of any group sets the lookup's ECC flag in cycle 30, and
its slots in that word are dropped from the candidates. A double-bit error in the rule table entry
sets the flag in cycle 39. The rule table is read only for lookups with a hit, so it has many
free cycles. Each bank reports every error on its own sideband.

The overflow array keeps its 670-bit entries in flops. Its maintenance port follows the bank
protocol. Reads return the entry with ``EccClean`` two cycles after the grant, ``MaintStage``
holds one entry that the token for table 42 writes in cycle 30, and the port is closed in that
cycle. The lookup hands the array that token in cycle 29, so its ready is a flop as in a bank,
and ``commit_done`` pulses in cycle 31. ``MaintWrite`` writes the entry at once. Because lookups compare every entry in every
cycle, the engine must use it only on an entry that no lookup can match, and it must make every
other change by ``MaintStage`` and a token. After reset the array clears one entry per cycle and
then raises its ``init_done``.

The ACL engine reaches the bucket tables and the overflow array through one slot port
(``apl_acl_slot_if``) and the rule table through its own ``apl_maint_if``. A slot request names its
bank by index, the 2G bucket tables in table order and then the overflow array at index 2G.
``apl_acl_slot_port`` in the lookup decodes the index into one request valid per bank, sends the
other request fields to every bank as wires and returns the addressed bank's ``req_ready``. An index
above 2G addresses no bank and is never granted. The slot port module also drives the answer fields
of the slot interface, because synthesis that keeps the hierarchy reads a modport output driven from
another module as driven by x (:doc:`design_review`, finding 36). The slot port also gathers the
``staged`` and ``commit_done`` flags of every bank into two vectors in the same order, and the
engine selects the pair of the table it commits.

The answers return on a chain through the groups. Each group merges its two bucket tables' answers
into the chain with ``apl_acl_answer_merge``, which ORs in every input whose valid bit is set, and
registers the result. The overflow array's answer enters group 0, each group passes its register to
the next, and the last group's register goes to ``apl_acl_slot_port``, which returns it as the slot
port's answer. A bucket table of group g therefore answers G - g cycles later than the bank
itself, and the overflow array G cycles later. The register is reset to zero. An OR merge needs
three rules, which the slot interface states:

* A bank drives its answer fields zero in every cycle in which it does not answer. The merge masks
  the bucket tables by their valid bits, and the overflow array clears its answer registers
  itself, because it joins the chain without a merge.
* At most one bank answers per cycle. Reads answer a fixed time after their grant, at most one
  request is granted per cycle, and the engine sends nothing while a write is open.
* The engine has answers open in one group at a time. The planner's reads of h0 and h1 and the
  mover's reads and writes stay in one group, and every other step waits for its answer before it
  addresses another bank. ``apl_acl_answer_chk`` at each merge asserts that no two answers meet.

The engine's slot and rule table requests leave two-entry skid buffers (``apl_skid``) in the
sequencer, so both ports are driven from flops and a request reaches the bank at least one cycle
after the step that decides it. The steps and the mover and update queue advance on the push into
the buffer, and the buffer's ready is a flop, so the bank's ``req_ready`` can come from logic or
from a flop. Order on each port is kept, and no step acts on a grant. The merge sits in the groups
rather than in the lookup wrapper because a merge in the wrapper would make every 731-bit answer a
pin of the ``acl_lookup`` layout unit.

Rule placement
~~~~~~~~~~~~~~

The ACL engine, the host table and the anchor table use the same bounded cuckoo placement over two
tables of four-slot buckets. An item has a home bucket in each table (h0 and h1), given by the two
hashes.

1. Free slot. Place the item in the lowest free slot of h0, or else in the lowest free slot of h1.
2. Chain. Starting with c = h0, repeat for k = 1 to 8: take the victim in slot (k - 1) mod 4 of
   bucket c and read its home bucket a in the other table. If a has a free slot, the chain has k
   moves. Otherwise set c = a. The chain fails if it runs past 8 moves or if a victim slot is
   already part of the chain. If the chain from h0 fails, the same search starts from h1.
3. Execution. The moves run from the free end. The last victim is written into the free slot, then
   each earlier victim is written over the old slot of the one after it, and finally the item is
   written over the first victim's old slot. Each write waits for the acknowledgement of the one
   before, so every moved item is visible in at least one slot in every cycle. The last write is
   the commit, and the others are plain writes.

The search reads every bucket before it writes anything. A failed search changes nothing.

A bucket can still become uncorrectable between the search and the execution. When the ACL
engine reads an uncorrectable word in step 3, the execution stops there. The moves already
written are kept, and the old slot of the last moved item, which still holds a second copy of it,
is cleared by a plain write of its bucket. That bucket was read correctable just before, and the
write is issued only after the move's own write has been acknowledged, so the item stays visible.
The item being placed is not written, and the uncorrectable bucket is left as it is for an audit.
After the command every placed item is held in exactly one slot.

An ACL insert first tries step 1 in each eligible group in group order, then step 2 in each
eligible group in group order. A rule that fits no group takes the lowest free entry of the
overflow array, and if that is full the insert completes with TABLE_FULL. The moved rules' rule
table locations are updated with plain writes. Rules do not move out of the overflow array.

An insert writes the rule table entry (action, location, valid) before its commit. A rule ID whose
delete has not yet left deferred free is pending, and an insert that names it waits until it is
released.

A delete reads the rule table entry and then the slot at its location. If the slot is valid and
holds the requested rule ID, the delete commits the slot invalid. If the slot is empty or holds
another rule ID (which happens after an audit write has cleared a corrupted bucket and the slot
has been reused), the engine leaves the slot alone and commits with no table write. Either way it
clears the rule table entry's valid bit, lowers the group's rule count and sends the rule ID to
deferred free, and the command completes with OK. The rule table entry's action bits stay as they
were, so a lookup that matched the slot before the commit still reads the right action.

A group pattern can be changed only while the group holds no rule, which the engine tracks with a
rule count per group.

Cuckoo planner
~~~~~~~~~~~~~~

Steps 1 and 2 of the placement run in ``apl_cuckoo_plan``, which the ACL engine and the host table
share. It owns no RAM. For one group it asks its client to read buckets and takes back, for each
slot, the used bit and the home bucket of the slot's item in the other table, which the client
computes by hashing the item. A request in free-slot mode reads h0 and then h1, which it sends only
after the h0 answer, and reports the lowest free slot or failure. The anchor ways buffer their
requests and can answer in either order, so this keeps the two answers apart on the shared path.
A request in chain mode does the same and then walks the chain from h0 and from h1 with one read
per move, reusing the contents of h0 and h1 from the first two reads. An uncorrectable bucket ends the plan with an error once every read has
been answered.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Port
     - Direction
     - Function
   * - ``start_valid``, ``start_ready``
     - in, out
     - request, taken while the planner is idle
   * - ``start_chain``
     - in
     - 0 runs step 1 only, 1 runs step 1 and then step 2
   * - ``start_home0``, ``start_home1``
     - in
     - the item's home buckets h0 and h1
   * - ``read_valid``, ``read_ready``, ``read_table``, ``read_bucket``
     - out, in, out, out
     - one bucket read, held until taken
   * - ``rsp_valid``, ``rsp_error``
     - in
     - contents of the next bucket in read order, and whether the word was uncorrectable
   * - ``rsp_used``, ``rsp_other_home``
     - in
     - per slot, the used bit and the item's home bucket in the other table
   * - ``done``
     - out
     - one-cycle pulse when the plan is ready. The results below hold until the next request
   * - ``plan_found``, ``plan_error``
     - out
     - a free slot or chain was found, or a read was uncorrectable. Neither means failure
   * - ``plan_moves``
     - out
     - number of moves k, 0 for a free slot in h0 or h1
   * - ``plan_table``, ``plan_bucket``, ``plan_slot``
     - out
     - positions 0 to k, from the item's slot to the free slot. Position j + 1 is where the item
       at position j moves

ACL update engine
~~~~~~~~~~~~~~~~~

``apl_acl_engine`` serves rule, pattern, range and audit commands one at a time. It keeps the group
patterns, a rule count per group and an in-use bit per overflow entry in flops, and it keeps the
rule IDs filed for deferred free in a list of 66 entries (the deferred-free queue plus the release
path), so an insert can tell whether its rule ID is pending by comparing it with every entry.
Rule IDs come back on ``rule_release`` in filing order and leave the list from its head.

The engine reaches the bucket tables one rule slot at a time. Every bucket-table request carries the
slot (``req_slice``) and 670 bits of data, and the bank merges a written slot into its word (a
read-modify-write for ``MaintWrite``, the staged word for ``MaintStage``). The engine therefore
never holds a bucket word. The command's step and its one slot register are held by
``apl_acl_engine_sequencer``, which also drives the slot request (bucket tables and overflow array)
and the rule table request for each step. The engine around it decodes the command, keeps the
directory, connects the planner, the mover and the rule table update queue, drives the slot port and
the rule table port, and selects the staging flags of the committed table. The planner's client is
``apl_acl_engine_probe``. It turns each bucket read that the planner asks for into four slot reads,
hashes each returned rule into the other table, and answers the planner once the fourth slot is in.
Any uncorrectable answer among the four marks the bucket as uncorrectable.

An insert checks its fields, waits while its rule ID is pending, and reads the rule table entry.
It then computes h0 and h1 for each eligible group in turn and runs the planner, first in
free-slot mode over every eligible group and then in chain mode. A plan is executed by the mover
(``apl_mover``, shared with the host table update) from the free end. It reads the free slot, to
find an uncorrectable word before anything is written, then, after that answer, the slot of the
last victim. It writes the victim into the free slot and waits for the acknowledgement before it
reads the next source slot and overwrites the old copy. Each read is issued only after the previous
write has been acknowledged, and the bank merges each slot into the word as it is at that time, so a bucket that
appears twice in a chain keeps both writes. Each move is reported to the rule table update queue
when its write is acknowledged. The queue reads each moved rule's entry and writes it back with
the new location while the moves continue. It has nine entries, one more than a chain can report,
and never fills. After the last move the mover waits until the queue is
empty, and then the item goes into position 0 with ``MaintStage``. That word is the commit, and
the new rule's entry is written after it. The engine requests the commit only when the staged
word and every rule table write have been acknowledged. An insert into the overflow array writes
the rule table entry and stages the entry at the lowest free index.

An uncorrectable word stops an insert with ECC_ERROR and no table write in its commit, and the
mover leaves each moved rule in one slot as follows.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Uncorrectable word
     - Outcome
   * - The free end's bucket or the first source bucket, before any move is written
     - Nothing is written
   * - A later source bucket (position j - 1, read after the move into position j + 1)
     - The moves into positions k to j + 1 are kept. The mover writes a zero slot at position j,
       which removes the copy that the last move left
   * - The bucket that a move writes into (position j), found by the write's acknowledgement
     - The mover writes a zero slot at position j again. The victim stays at position j - 1, and
       the moves into positions k to j + 1 are kept
   * - Position 0's bucket, read for the last move
     - As for a later source bucket. Nothing is staged
   * - A moved rule's rule table entry, on read-back
     - The queue leaves the entry as it is, and every move is completed. Instead of staging the
       item, the mover writes a zero slot at position 0

Because every uncorrectable word is found before the item is staged, no staged word is ever left
without its commit. An error that appears in position 0's word after its last read stays in its
own lanes, and the staged item is still committed. A lookup that hits the uncorrectable bucket or
rule table entry traps, and the word stays until an audit write or repair replaces it. A moved
rule whose entry was uncorrectable keeps its old location, so a delete of it returns ECC_ERROR
until the entry is repaired with the location of its one slot.

A delete that finds its slot stages a zero slot there (an overflow delete stages a zero entry)
and clears the valid bit of the rule table entry. Its commit files the rule ID as ``apl_free_t``
with allocator 16 and sets ``req_unlinks``, so the token advances the epoch. A pattern change is
written to the lookup unit and a range entry to the front end's shadow copy in the cycle after the
command's commit is granted. The next command decodes two cycles after that grant at the earliest,
so a swap, an audit read or an insert into the group that follows at once sees the write. A range swap commits with table id 40 or 41, and an audit read of a range table
takes the front end's active entry at decode. The swap's commit is granted before its token
reaches the front end, so the engine then waits, as it does after the commit of any other table,
until the front end raises ``range_swapped`` in the cycle it copies the table. The engine decodes
its next command no earlier than the cycle after the copy, and an audit read queued right behind
the swap returns the new entry. The wait lasts until the intake gives the token a slot, which under
back-to-back requests is the next gap.

The lanes of a bucket word are aligned to its slots, six lanes per slot, so an audit of bucket
lane L reads slot L / 6 only and selects or replaces lane L mod 6 of that slot. An audit of a rule
or overflow word reads the whole word. Besides the word's status, a maintenance read returns the
status of every lane of the word (``rsp_lane_ecc``), so an audit read reports the addressed lane's
own status, and an audit write or repair with ZERO_LANES clear gives ECC_ERROR only when a lane
other than the addressed one is uncorrectable. An audit write of a bucket stages the merged slot.
With ZERO_LANES set it then stages the bucket's other three slots as zeros into the same staged
word, which the bank accepts because they address the staged word. Apart from these, no request
reaches a bank that holds the engine's staged word before its commit.

The registers ``ACL_RULES_USED`` and ``ACL_OVERFLOW_USED`` count rule IDs that are present or
pending and overflow entries in use. Both are zero after reset and again once every rule has been
deleted and a fence has completed.

IPv6 host table
---------------

/128 routes live in a two-way cuckoo hash with four entries per bucket and an 8-entry stash in
flops. Way 0 is indexed by the CRC-32 hash and way 1 by the CRC-32C hash of {vrf, address}
(defined in :doc:`interface`). An IPv6 lookup with a good VRF reads both ways in cycle 29 and
compares the eight entries and the stash with its VRF and destination address. A hit gives the
route result, skips the result table and beats any long-prefix or walk match.

The unit (``apl_host_table``) takes the family, VRF and destination address from the front end's
ACL key in cycle 2, together with the token of that slot. It forms both hashes in cycle 2 and
carries them, the key and the token to cycle 29, where it drives the two way banks. The hashes and
the key wait in a 32-word register file (written in cycle 2, read in cycle 28), and only the read
flag and the token are kept in flops. A token for
table 18 or 19 commits that way in cycle 29, and a token for table 43 commits the stash in cycle
31. In cycle 31 the unit compares the eight corrected way entries and the eight stash entries with
the key and registers one match bit and the route of each. In cycle 32 it takes the lowest match
(way 0 slots, then way 1, then the stash) and registers the host result, which
``apl_route_read`` samples in cycle 33. Two entries can match only while a cuckoo move has copied
an entry, and both copies then hold the same route. A double-bit error in either way word sets the
result's ECC flag whatever the compare gives, so the lookup traps, and the bank logs the bucket.

Both ways are table banks with SECDED in five lanes, scrub, error injection and init. The stash
has no check bits. Its maintenance port has the timing of a bank port (responses in order,
``BankReadLatency`` cycles after the grant), and it is ready in every cycle after reset except
the stash commit cycle. Because every lookup compares every stash entry, a stash change that
lookups can see is made only by a staged commit. Reset clears the stash entries.

Host table updates
~~~~~~~~~~~~~~~~~~

The route engine hands every IPv6 /128 route command and every audit of tables 18, 19 and 43 to
``apl_host_update``, which owns the two way ports and the stash port. The route control decodes
the command and decides BAD_COMMAND and UNSUPPORTED_LENGTH itself. It then passes the command on
and forwards the unit's commit request or completion to the commit sequencer, and it takes its next
command only when the unit reports the command done. The unit raises done from a flop in the
cycle after it returns to idle, so the route engine stays busy one cycle after the last handshake
of a host command or an anchor audit. Host commands therefore keep command queue order with every
other route command.

A route command reads both home buckets and all eight stash entries. If either home bucket is
uncorrectable, the command completes with ECC_ERROR. Otherwise the lowest matching entry (way 0,
then way 1, then the stash) decides EXISTS and NOT_FOUND. A replace stages the home bucket or the
stash entry with the route changed in place, and a delete stages it with the entry cleared to
zero. An insert of an absent route runs the shared planner in chain mode from its two homes, and
the outcome is one of the following:

* A free slot in h0 or h1. The home bucket read by the lookup is staged with the new entry.
* A chain of 1 to 8 moves. ``apl_mover``, the module that also executes ACL chains, runs it from
  the free end (each read issued after the previous write is acknowledged, the old copy
  overwritten only after the new copy is acknowledged) and stages the home bucket with the item
  over the first victim.
* No chain. The new entry is staged at the lowest free stash entry. With the stash full the insert
  completes with TABLE_FULL and nothing has been written.

An uncorrectable bucket read by the search gives ECC_ERROR, again with nothing written. The
planner's responses are registered, and their four entries are hashed into the other way in the
following cycle, so no CRC sits behind a bank's read data. Every host command commits at most one
word, of table 18, 19 or 43, and requests the commit only after the staged word has been
acknowledged.

The anchor table's update unit is a second instance of ``apl_host_update``, so a new anchor entry
is placed by exactly this procedure, over the anchor hashes and with the anchor stash as the
fallback. That instance stages each anchor word and leaves the commit request to the route
control, which makes it once the extension and result writes of the command have been acknowledged
(see Long-prefix updates).

A /128 route takes no result-table entry. Its route word is held in the host entry (route
[16:0]), and a host hit skips the result table, so an insert has nothing to allocate and a delete
nothing to free. A replace changes the inline route with the one commit of the entry's word.

A host delete files no free and does not set ``epoch_advance``, as the epoch rule below states for
every commit that unlinks nothing. The next insert can reuse the freed slot while lookups that
read the slot before the delete are still in flight, and this needs no epoch. Those lookups read
both ways in cycle 29 and carry the words in their own registers, and the stash is compared in
cycle 31 and changes only in a token's cycle 31. The slot is written again either by a later token,
which reaches cycles 29 and 31 after every older lookup, or by a move, which copies an entry that
is already visible in its other home. No lookup can therefore see the reuse.

An audit reads the addressed word through its port. A read returns the lane and the lane's own
status, and the stash always reports clean. A write or repair of a way word merges the lane into
the corrected word (or into zeros with ZERO_LANES), stages it and commits it, under the ECC_ERROR
and NOT_REPAIRED rules of :doc:`interface`. An audit write or repair of the stash completes with
BAD_COMMAND, because the stash is a flop table.

A move can meet an uncorrectable bucket only if an error is injected between the search and the
moves. When no move has been written yet, the insert completes with ECC_ERROR at once. Otherwise
the entry moved last is held in its old and its new slot, so the mover writes its old bucket back
with that slot cleared before the insert completes with ECC_ERROR. The new copy is already
acknowledged, so the entry stays visible, and every entry is again held in exactly one slot. The
moves already made are kept, and each of them has placed its entry in its other home.

ECMP and next hops
------------------

A route whose result kind is a group reads its group descriptor in cycle 35. The group is invalid
when its index is at or above the group count, its descriptor is not valid, or its member count is
zero. Otherwise bucket b is flow_hash[7:0] for a wide group and flow_hash[5:0] otherwise, and the
lookup reads pool word bucket_base + (b >> 3) in cycle 37 and takes lane b[2:0] as the next-hop
index. A group's buckets are one block of 8 pool words (64 buckets) or 32 pool words (256
buckets). A member change writes a whole new bucket array and commits it with one descriptor
write, and the old array goes to deferred free. The reassignment rule is in :doc:`interface`.

Member list
~~~~~~~~~~~

A member command works on a copy of the group's bucket map in flops (``apl_ecmp_map``) and on a
member list that ``apl_ecmp_members`` builds from it in two register files. Both register files sit
behind ``apl_ram_1r1w``, and no step searches them. Every address comes from a counter, an offset
register or a field read earlier.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Array
     - Depth
     - Word
   * - Element RAM
     - 2 x largest group
     - next-hop index and bucket index, in two halves that the sort passes alternate between
   * - Member RAM
     - largest group
     - next-hop index, current bucket count (9 bits) and the position of the member's first
       element in the sorted halves

The command runs these steps, one RAM access per cycle each:

1. The count pass reads the group's pool words and steps through the buckets in ascending order.
   Every bucket not held by the command's member is written to the element RAM. A create loads its
   members instead, with their positions.
2. An LSD radix sort on 4-bit digits of the 16-bit index makes four passes. Each pass turns the 16
   digit counts into offsets in 16 cycles, then moves every element to the other half at the
   offset of its digit while counting the next digit. The sort is stable, so the elements of one
   member stay in ascending bucket order.
3. The run walk reads the sorted elements and writes one member RAM entry per run. It also keeps
   the member count m, the longest and the shortest run, and whether any run is longer than one
   (a repeated create member).
4. An add walks the list from the longest count downwards. Each entry at the current level gives
   one bucket, the highest-numbered one it still holds, which the element at its first position
   plus its current count minus one names. The level drops after each walk until the add's share
   is handed out. A remove walks from the shortest count upwards, and each entry at the level takes
   the lowest bucket of the removed member that is still unassigned.

Statuses that depend on the array, such as EXISTS, NOT_FOUND, TABLE_FULL for a group with as many
members as buckets, and BAD_COMMAND for the last member, are decided after the run walk from the
array as read, never from the descriptor's member count. A swap waits for the run walk too,
because the new descriptor's member count is m + 1.

A pick rewrites its entry two cycles after reading it, so a walk over one or two entries waits
for the write before it reads the entry again. An add hands its buckets out in donor order, so no
bucket word of an add is written to the pool until its walk has ended. A remove finishes its
words in ascending order and writes each one as soon as it is complete. A create or a swap writes
its words after its pass over the buckets, because the pass and the pool writes share the map's
one word read port.

Both register files are scratch space for the command in flight and carry no SECDED. Every entry
that a command reads was written earlier by the same command, so nothing from an earlier command
or from before a reset is used. Reset and the start of every create or member command clear the
walk state and the digit counts, and the RAM contents are never cleared. The time each member
command may take is given in :doc:`interface`.

A member remove that took the pool reserve restores it as described under Reserve. Its first
commit files nothing and does not advance the epoch. The manager then waits ``BucketReadCycle -
GroupReadCycle`` (2) cycles after the commit is written, because a lookup reads the pool exactly
that long after the descriptor, and writes the new buckets into the old block. The second commit
points the group at the old block again and files the reserve block. The manager takes its next
command only once no free of the pool allocator is left in deferred free or on its way back.

An ACL redirect replaces the route's next-hop index before the next-hop read in cycle 39. A
next-hop index at or above the next-hop depth, or an entry that is not valid, makes the next hop
invalid.

Commits, tokens and epochs
--------------------------

Every change that a lookup can observe is one commit: one word of one table written by a commit
token, or one copy of a range table. Everything else an engine writes either lands where no
lookup can reach it yet (a new child, result or bucket array, a rule table entry or a shadow range
entry) or duplicates an entry that is already visible (a cuckoo move), so it cannot change a
result.

An engine requests its commit only after every write of the command has been acknowledged by its
bank. It stages the commit word in the target bank (``MaintStage``), files the blocks it unlinks,
and then requests the commit on ``apl_commit_if`` with the completion record. The commit sequencer
grants commits in command queue order. A command that commits nothing (a failure, an audit read, a
nop, a fence) still takes its turn and posts its completion at its turn without a token. An
engine may prepare its next command while an earlier command of another engine has not yet
committed, but it starts its next command only after its commit has been written. The commit of a
range swap is written when the front end copies the table.

The command queue writes each descriptor into its register files in the cycle after the push,
from a register, so that no macro write pin is timed from the command window. A descriptor pushed
in cycle t into an empty queue is at the head in cycle t + 3, one cycle later than a direct write
would allow. The dispatcher takes the head into a two-entry skid buffer (``apl_skid``) and
dispatches from its output, so the command is offered to its engine from cycle t + 4. The head
descriptor leaves a register file and the engines' ready leaves their state decodes, and both
arrive late in the cycle. Dispatching from the buffer keeps them off every output of the control
unit. The queue's count, and with it ``CMD_SPACE`` and the push ready, includes a descriptor from
its push until its dispatch, also while it waits in the skid buffer. The dispatcher reports each
dispatch to the queue from a flop, so a command dispatched in cycle d frees its slot in cycle
d + 2. ``STATUS.IDLE`` and ``EPOCH.HOLD`` are registered in the control unit, so each shows its
condition one cycle after it holds. The completion queue writes its records directly.

The dispatcher hands each command to its engine in queue order and records the engine and the
sequence number in a 16-entry order queue, from which the commit sequencer takes each turn. The
commands that the dispatcher completes itself (NOP, FENCE and refused commands) wait for their
turn in a 4-entry queue of their own. A command waits at the output of the skid buffer while the
order queue or, for its own commands, the dispatcher's queue is full, and the sequencer grants a
turn only while the completion queue has room. No entry is ever offered to a full queue.

The engines do not see the whole descriptor. Each engine's ``apl_command_if`` carries the
sequence number and a packed structure of the fields that the engine reads, defined in ``apl_pkg``
together with the function that fills it. The dispatcher fills the three structures from the
output of its skid buffer, and the engine latches its structure with the handshake. Every field
keeps its descriptor width, because the engine checks it at full width. Where the layouts of one
engine's commands share bytes, the structure carries those bytes once and the engine names the
fields within them. The route engine, for example, takes the index and kind of an insert and the
address of an audit from the same four bytes.

.. list-table::
   :header-rows: 1
   :widths: 18 22 48 12

   * - Engine
     - Structure
     - Descriptor bytes
     - Bits
   * - Route engine
     - ``apl_route_fields_t``
     - 0, bit 0 of 1, 16 and 17, bit 0 of 18, 19 to 23, 32 to 47
     - 194
   * - ECMP manager
     - ``apl_ecmp_fields_t``
     - 0, 16 and 17, bit 0 of 18, 19 to 23, 32 to 127
     - 833
   * - ACL engine
     - ``apl_acl_fields_t``
     - 0, bit 0 of 1, 16 to 27, 32 to 111
     - 745

The sequencer asks the front end for a slot on ``apl_token_if``. The front end places the token in
the intake register in a cycle in which it accepts no request, so tokens never lower
``s_axis_req_tready`` (under back-to-back requests a commit waits for a gap). The sequencer posts
the command's completion from a register in the cycle after the token is taken. The token then
travels with the
lookups. At each bank's read cycle, if its table id matches, the stage drives ``commit`` instead of
``read`` and the bank writes its staged word and pulses ``commit_done``. A lookup therefore sees a
commit at every table or at none, and a lookup that enters later sees every commit an earlier one
saw. A token whose table id is ``TableNone`` writes nothing and only carries an epoch advance.

Each lookup is stamped with the 2-bit current epoch at entry. The front end counts the lookups of
each epoch from entry until cycle 39, and ``busy[e]`` is high while the count of epoch e is not
zero. A commit that unlinks blocks (or deletes an ACL rule, whose ID is freed the same way) sets
``epoch_advance``, and the epoch register increments when its token enters, so lookups accepted
after the token carry the new epoch. Only such commits advance the epoch. With current epoch C,
such a commit may enter only when ``busy[C+1 mod 4]`` is low and no free is pending under
C+1 mod 4.

The deferred-free queue holds 64 entries (``apl_free_t`` plus the epoch). The sequencer takes the
frees of the command that has the turn into a 2-entry stage, stamps each with the current epoch C
as it enters, and passes it to the deferred-free queue in a later cycle. Frees enter only while no
token is pending, and a commit is granted only once the stage is empty, so every free is in the
deferred-free queue under C before the token that advances the epoch. The stage is not counted in
``EPOCH[22:16]``. The entry at the head, filed under
E, is released when E is no longer current and ``busy[e]`` is low for every epoch e from C+1 mod 4
forward to E. A released block returns to its allocator, and a released rule ID becomes free for
insert. The allocator ids in ``apl_free_t`` are 0 to 13 for node banks 1 to 14, 14 for the result
table, 15 for the bucket pool, 16 for ACL rule IDs (address = rule ID) and 17 to 31 for extension
banks 2 to 16.

The sequencer decides each grant one cycle ahead from registered state and drives the engine's
``req_ready`` from a flop. A turn therefore lasts at least 2 cycles, and the next command's grant
comes no earlier than 2 cycles after the previous completion is posted. The sequencer holds a
token, which stalls commands and never lookups, while the completion queue is full or a post is
in flight, while the stage still holds a free, or while the epoch cannot advance. A fence completes at its turn once the deferred-free queue is empty and every released
block has reached its allocator.

A command keeps its turn until its last commit, and its completion is posted with that last
token. Only a delete that restores an allocator reserve (below) has more than one commit.

The ordering models fixed the following rules, which the RTL must keep exactly:

- Frees travel with the commit request and are filed under the epoch that is current before the
  token advances it. Filing them under the epoch the token opens deadlocks a command that waits
  for its own block.
- The deferred-free queue releases at most one entry per cycle, oldest first, so it needs no
  search.
- A free counts as pending for its allocator until the allocator has marked the block free. An
  allocation that fails while a free is pending waits, and TABLE_FULL is returned only when no
  block is free (an insert may not take the reserve) and none is pending.
- A command that commits nothing takes its turn without a token and without an idle entry cycle.
  It needs only room in the completion queue.
- An insert of a rule ID that is present gives EXISTS, an insert of a rule ID in deferred free
  waits for it, and a delete of a rule ID in deferred free gives NOT_FOUND.
- A bank acknowledges a write in the cycle it writes the word, never at acceptance.
- In a move, the removal of the old copy may be the commit itself. It is requested only after the
  new copy has been acknowledged.
- The staged word is written in exactly the cycle the token is at the bank's read stage, and in no
  other cycle. One staging register per bank is enough, because each table has one owner and an
  engine starts its next command only after its commit is written.
- A scrub write-back is dropped when a commit or a maintenance write has written the word since
  the scrub read it, and deferred when a stage or a slice write takes the bank's code-word
  register first.
- A lookup is counted from its entry cycle through the cycle of its last read (cycle 39). A block
  released in one cycle can be granted in the next.
- Commands progress only while lookups leave idle entry cycles. Once epoch E+1 has drained, a
  ready turn waits at most the longest run of back-to-back requests, and an allocation waiting for
  a pending free gets its block at most 40 cycles after the last lookup of the free's epoch (or an
  older one) entered, plus one cycle per older entry in the deferred-free queue. Where the
  allocator picked a retry of that allocation in the cycle before the release reached it, the
  release waits 2 cycles more, for the retry's refusal.

The commit, epoch and reclamation rules and the make-before-break moves are model-checked in
Murphi. The models, what they cover and what they leave out are described in
:doc:`ordering_model`.

Allocators
----------

Each node bank, each extension bank, the result table and the bucket pool has a buddy allocator.
Only the route engine uses the node, extension and result allocators, and only the ECMP manager
uses the pool allocator.

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 30

   * - Allocator
     - Table
     - Block sizes (size class)
     - Free count after reset
   * - 0 to 13
     - node bank 1 to 14
     - 1, 2, 4, 8, 16 nodes (0 to 4)
     - depth / 16 blocks of class 4
   * - 14
     - result table
     - 1 to 32 entries (0 to 5)
     - depth / 32 blocks of class 5
   * - 15
     - bucket pool
     - 8, 16, 32 words (3 to 5), requests of 64 buckets (class 3) or 256 buckets (class 5)
     - groups + 8 blocks of class 5
   * - 17 to 31
     - extension bank 2 to 16
     - 1, 2, 4, 8, 16 nodes (0 to 4)
     - depth / 16 blocks of class 4

Id 16 stands for the ACL rule IDs in deferred free and is not a buddy allocator. A build with
extension depth 0 has no allocators 17 to 31.

The size class is log2 of the block size in table words. A request takes the lowest-addressed free
block of the smallest class that fits, splits it, and leaves the upper halves free. A free merges
the block with its buddy while the buddy is free. Each class has a free bitmap with one bit per
aligned block, held in 64-bit words with SECDED. The bitmaps of all classes of one allocator share
one single-port RAM, smallest class first, and a class keeps a summary in flops with one bit per
word that has a free block. The RAM is at least 64 words deep, the depth of the smallest macro,
because the bitmaps of a 1,024-node bank (31 words) would otherwise be built from flops. A priority
encoder over the summary finds the word to read, so no loop searches a RAM.

The RAM takes one word access per cycle. An allocation reads the word that the summary points at
and is granted 5 cycles after its handshake, whatever it splits. It then writes that word, and for a
split reads and then writes one word for each class below the block it found. A free reads one
word for each class from its own class up to the largest, and then writes them back with the merge
applied, so a free of class k in an allocator whose largest class is m keeps the allocator busy for
2 (m - k + 1) + 2 cycles. Each allocator serves one request at a time, and a refused allocation is
answered 2 cycles after its handshake. After reset each allocator writes every word of its RAM, one
per cycle, and then accepts requests with every block free.

An allocator picks among its four requesters (allocation, free, release and injection) in
round-robin order, starting after the one it served last, and it offers ready in the next cycle
to the port that it picked. An allocation or a free that reaches an idle allocator with no pick
standing is therefore taken in the cycle after it arrives. A release is offered whenever no port
asked in the previous cycle, so an idle allocator takes it in the cycle it arrives, and the
deferred-free queue can pass one entry per cycle to idle allocators. Every ready is low in each
cycle in which rst_n is low, including the cycle in which it falls.

A grant is Ok, Pending (no block fits but frees for this allocator are waiting in deferred free,
so the client waits and asks again) or Full. An engine allocates everything a command needs before
it writes anything. On Full it returns what it took at once, because no lookup has seen it, and
completes with TABLE_FULL.

Reserve
~~~~~~~

Copy-on-write means that a delete also allocates, so each allocator keeps a reserve of one largest
block (16 nodes, 32 results, or one group of the largest size). Only a route delete and an ECMP
member remove may take it (``alloc_reserve``). Any other request is refused if it would take or
split the last free block of the largest class. The allocator reports when a grant has left no
free block of the largest class, which means the reserve was used.

A delete that used a reserve restores it before its engine starts the next command. Its first
commit advances the epoch as usual, but the engine keeps its old blocks instead of sending them to
deferred free, and waits until the lookups that could read them have left (the release condition
for the epoch that the commit closed). It then builds the same changed path again, placing each new
array at the start of the old block it replaced, which is at least as large. It returns the unused
part of each old block to its allocator at once and commits again at the same word. The new blocks,
including the piece of the reserve, go to deferred free, and the engine waits until they are back
in their allocators. The reserve is whole again before the next command, so a delete never fails
for space.

The route engine waits ``LastReadCycle`` (39) cycles after the first commit is written before it
writes the old block again. The pipeline never stalls, so by then every lookup that entered ahead
of the token has passed its last read, which is the release condition of the epoch the token
closed. The first commit carries the epoch advance and files no frees. The unused part of an old
block is returned as buddy halves from the top down, so a block of class k that now holds an array
of class j gives back one block of each class from k - 1 down to j. The second commit files every
block the delete unlinked, with each replaced old block swapped for the new block that was written
first, and the engine starts its next command only when no free of the node, extension or result
allocators is left in deferred free or on its way back.

Errors in allocator words
~~~~~~~~~~~~~~~~~~~~~~~~~

A single-bit error in a bitmap word is corrected, counted and written back by the allocator. An
uncorrectable error in a bitmap word, found by an allocation, a free or a merge, is handled as
follows.

* The allocator writes the word back with every block taken and fresh check bits, and clears its
  summary bit. The allocator keeps no other record of the word.
* The error is logged with source allocator, the allocator id and the word address {class, word
  index}, and counted as uncorrectable.
* A free whose merge chain reaches the word is retired without returning its block.
* An allocation that found the error searches again without the word.

The blocks that were free in the word stay out of use until reset, which loses at most the span of
the word, 64 blocks of its size class (64 x 2^class table words). A block of the word that was
taken is returned by its own free later, because the rewritten word shows it taken, so the buddy
rules hold for it. The allocator's bit in ``ALLOC_LOST`` is set. Its free counts then still
include the free blocks that the word held, and the guarantee that a delete never fails for space
no longer holds for that allocator until reset.

Table bank
----------

``apl_table_bank`` wraps one ``apl_ram_sp`` (the ASAP7 fakeram has one port and no write mask) with
SECDED, the lookup port, the maintenance port, the commit stage, the init sweep and the scrubber. A
word of W data bits is coded as L = ceil(W / 128) lanes, each with its own extended Hamming check
bits. Lane i holds floor((W + L - 1 - i) / L) data bits, so lane widths differ by at most one bit,
and the lanes are placed in order from data bit 0. A bank built with ``SLICES`` = S splits each of
its S slices of W / S bits in the same way, slice 0 lowest, so that no lane crosses a slice
boundary. The ACL bucket tables are built with four slices, one per rule slot, so a bucket word has
24 lanes (six of 112, 112, 112, 112, 111 and 111 bits per slot) and 2,872 stored bits. A host bucket
word has 5 lanes (four of 125 bits, then 124), an anchor bucket word 6 lanes (four of 109 bits, then
two of 108), and every other RAM word one lane. For audit commands the overflow entry (6 lanes of
112, 112, 112, 112, 111 and 111 bits), the host stash entry (2 lanes of 78 bits) and the anchor
stash entry (lanes of 82 and 81 bits) are split the same way. A word has one status per read: clean,
corrected (some lane had a single-bit error) or uncorrectable (some lane had a double-bit error).

In each cycle the bank serves, in this order: the lookup slot (a read or the token's commit write),
the maintenance port, the write of a merged slice, an error injection, and the scrubber. Each unit
fans the injection request out to its banks by table id. Every fan-out registers the request on the
way down and the gathered answer (owned, done and skipped) on the way up, and a bank or allocator
registers its claim, so every unit boundary on the injection path is driven from a flop. Each target
reports the cycles from its request to its owned answer as a constant (``owned_latency``, 1 for a
bank or allocator, 0 for a tie-off), and each fan-out reports 2 more than its slowest child from a
register, which settles within the depth of the tree after reset. The
fan-out at the top level answers a request that no target owns (an address or lane that the word
does not have) with SKIPPED once its slowest child has answered. The ACL bucket banks and the anchor
ways sit behind three fan-outs and set that wait in every build. A bound checker fails if a child's
owned rises later than it reports. The register block starts no injection at a table or allocator
that the build does not contain.

The owner of the lookup slot raises ``slot.reserve`` in the cycle before every ``read`` or
``commit``, from one of its own flops. It may also reserve a cycle that it then leaves unused, which
only costs that cycle's maintenance slot. A bank opens its maintenance port for the next cycle from
the reservation, so ``maint.req_ready`` is a flop and does not depend on the request. It is high in
a cycle when, in the cycle before, init was done, the slot was not reserved, no slice merge was
read or left waiting for its write, and either a word was staged or the bank had neither an
injection nor a deferred scrub correction in progress. An injection counts from the cycle after the
bank starts it until the bank leaves its hold (see Error injection). Every handshake is the grant,
and a maintenance response returns ``BankReadLatency`` (2) cycles after it, in request order. A
slice write answers 2 cycles after its RAM write. Reads return corrected data, the word's status and
the status of each lane of the word (``rsp_lane_ecc``, lane k at index k, so ``MaintLanes`` is 24),
and writes and stages return an acknowledgement.

Because ``req_ready`` is a flop, it can still be high in the first cycle of a reset. The bank
ignores a handshake in that cycle, and so does the engine, which is in reset too. From the second
reset cycle until the cycle after ``init_done`` rises, ``req_ready`` is low.

A bank built with ``MAINT_REGISTER`` has no owner that can reserve its slot a cycle ahead. The
root, short-A and short-B banks and the anchor ways are read from the intake register, which is
loaded only in the cycle before the read, and the four result-stage banks decode their reads from
the walk's result in the read cycle. Such a bank takes maintenance requests into a two-entry buffer
(``apl_skid``) with a registered ready and arbitrates the oldest one in its own cycle. It is granted
when the slot is unused, no slice merge holds the port, and it is not a word operation that must
wait (see below). Its ``maint.req_ready`` is high in a cycle when the buffer held at most one
request at the end of the cycle before, so requests still pass at one per free cycle. A request is
granted at the earliest in the cycle after its handshake, so its response comes at least 3 cycles
after the handshake. An engine must take responses by order and tag, and it can have up to
``MaintInFlight`` (4, that is ``BankReadLatency`` + 2) requests accepted and not answered on one
port. Two buffered banks can answer in either order or in the same cycle, so an engine whose
banks share one answer path sends to the second bank only after the first has answered. The
cuckoo planner and the mover work this way.

A bank built with ``EARLY_SLOT`` drives the corrected word and its error flags on the lookup port
in the cycle after the read, unregistered. Its read register then holds only maintenance read
data, one slice wide in a bank with slices. The ACL bucket tables use this option.

Code-word register
~~~~~~~~~~~~~~~~~~

Each bank has one register as wide as its stored word. It holds the staged commit word, the
word of a slice write between its read and its RAM write, the word an injection writes back, and
the word a scrub writes back. Only one of them holds it at a time:

* A stage, and in a bank with slices a write, takes the register at its grant and keeps it until
  the commit or the RAM write. While an injection is in progress or the scrubber has a deferred
  correction (see below) and no word is staged, a bank without the buffer closes its port to
  every request, and a buffered bank holds back only such word operations. Neither then waits
  behind a run of stages. The port closes in the cycle after the injection or correction starts,
  so it can still grant one request ahead of it.
* While a word is staged, a stage to the same address is accepted and replaces its slice in the
  staged word. The engine must offer no stage to another address and no slice write until the
  commit, because the port stays open. A buffered bank holds such a request back itself. Reads,
  and writes of a one-slice bank, are served as usual and return or change the RAM word.
* An injection reads its word only while no maintenance request holds the register, so an
  injection requested while a word is staged waits for that word's commit.
* A scrub read that finds a correctable error loads the register only if it is free. When it is
  not, or when a stage, a slice write or an injection takes the register before the write-back,
  the correction is deferred. The scrubber keeps its address and reads the word again once the
  register is free. A deferred correction is dropped when scrubbing is turned off.

``staged`` stays high until the token's commit writes the staged word, and ``commit_done`` pulses
in the cycle after the write, which is the first cycle with ``staged`` low. A commit needs
``staged``. With one slice it is set in the cycle after the stage grant. With slices it is set two cycles after the grant, together with the stage response, because the word
is read in the grant cycle and merged in the next, so the token must not reach the bank before
the stage response.

Slices
~~~~~~

A bank built with ``SLICES`` greater than one (which needs ``EARLY_SLOT``) carries one slice on
its maintenance port (``apl_maint_if`` with ``DATA_W`` the slice width and ``req_slice`` the
slice index). The lookup port still reads the whole word.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Request
     - Bank operation
   * - ``MaintRead``
     - Reads the word in the grant cycle and returns the corrected slice two cycles later, with the
       status of the whole word and of each of its lanes
   * - ``MaintWrite``
     - Reads the word in the grant cycle, loads the encoded slice into the register, and in the
       next cycle loads the other slices from the read word with their single-bit errors
       corrected. Lanes with a double-bit error are kept as they are. The word is written in the
       next free cycle, and the response comes two cycles after that write with the status of the
       lanes that were kept (corrected or uncorrectable). ``req_ready`` is low from the grant to
       the write
   * - ``MaintStage``
     - Merges like ``MaintWrite`` and keeps the word staged until the commit. A stage into the
       staged word replaces that slice without a read
   * - Read of the merge
     - Reports its error on the sideband with source maintenance

The code word of zero data is all zeros. During reset and init the encoder input is held at zero
and the register loads its output in every slice, so the init sweep writes the register.

Init and scrub
~~~~~~~~~~~~~~

After reset the bank writes zero data with valid check bits to address k in cycle k, then raises
``init_done``.

The scrubber steps through the bank one address at a time. A counter raises a read request every
``SCRUB_INTERVAL`` cycles (0 turns it off), and the scrubber issues the read in the next cycle that
no one else uses once its previous read and any write-back are done. When a lane has a single-bit
error it writes the word back in a later free cycle with every such lane corrected, and lanes with
a double-bit error are written back unchanged. The write-back is dropped when any write reached
that address after the scrub read, and deferred as described above when the register is taken. A
word whose only errors are double-bit errors is reported and never written. The scrubber waits
while an injection is in progress. Allocator bitmap words are not scrubbed.

The error sideband (``apl_bank_error_t``) carries one event per word read with an error, with its
source (lookup, maintenance or scrub) and address. A double-bit error seen by a lookup also sets
that lookup's ECC flag, its walk reads no deeper bank, and its result is a trap with the ECC
reason. An engine that reads an uncorrectable word while preparing a command changes nothing and
completes with ECC_ERROR.

Error injection for tests reads the stored codeword of the chosen address in a free cycle and
writes it back with data bits 0 (single) or 0 and 1 (double) of the chosen lane inverted. It is
skipped if the address was written in between, which only a write of a buffered one-slice bank
can do. A bank without the buffer closes its port once the injection starts, and every other
write waits for the injection. The request stays valid while the registered done climbs the
fan-out, so a finished bank holds until it sees the request fall and only then takes a new one.
The bank counts as busy during that hold. Until GO reads 0, a bank without the buffer keeps its
port closed unless a word is staged, a buffered bank holds back stages and slice writes, and the
scrubber stays off the word. An allocator marks a granted injection as taken until
its request falls, because a second grant would invert the same bits back.

Repair
~~~~~~

The error log gives software the table and address of every uncorrectable word. The table's owner
serves audit commands in queue order, and an audit write or repair is a commit of one word.

* The plain audit write (``OpAuditWrite``) commits its word unconditionally. It can overwrite a
  word that a queued update has made live, so you must use it only with updates stopped.
* The repair form (``OpAuditRepair``) reads the word at its turn, after every earlier command of
  the owner has committed. It commits the new value only if the word is still uncorrectable.
  Otherwise it changes nothing and completes with NOT_REPAIRED, so a repair can never wipe a word
  that an update has rewritten since the error was logged.

An audit write changes the one word and nothing else. Blocks that only the lost word referenced
stay allocated until reset, and engine state such as rule table entries and group rule counts is
not adjusted (a later rule delete handles the mismatch as described under rule placement).

An audit write or repair of an anchor way word (table 44 or 45) commits the merged word with the
valid bit of all four entries clear, whatever the lane data, under the same ECC_ERROR and
NOT_REPAIRED rules. The route engine's anchor update unit (the instance of ``apl_host_update`` built
with ``CLEAR_VALID``) clears the four bits after it has merged the lane into the word as read, so
those rules see the word as it was. The 163-bit entries do not line up with the 109-bit lanes, so a
lane write could otherwise leave an entry valid with part of its result base replaced, and lookups
would forward to a wrong result instead of trapping. Every long prefix whose /64 had its entry in
that bucket is then absent, and the extension blocks and result arrays of its trie stay allocated
until reset. Software adds those prefixes again as described in :doc:`interface` (Repairing an
anchor bucket).

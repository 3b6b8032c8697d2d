Antipolo-LPM interface
======================

Antipolo-LPM is seen through four ports on one clock: an AXI4-Stream request port and result port
for lookups, a full AXI4 slave that carries command descriptors in and completion records out, and
an AXI4-Lite slave for registers, plus a level interrupt. Lookups are answered at a fixed latency
in request order. Commands change the tables while lookups run, and each command becomes visible
to lookups at one instant, in command order. The units behind the ports are described in
:doc:`architecture`.

Ports
-----

``apl_top`` has flat ports. Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 360 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_req_tvalid``
     - in
     - 1
     - lookup request valid
   * - ``s_axis_req_tready``
     - out
     - 1
     - lookup request ready
   * - ``s_axis_req_tdata``
     - in
     - 384
     - lookup request, one per beat
   * - ``m_axis_res_tvalid``
     - out
     - 1
     - lookup result valid
   * - ``m_axis_res_tready``
     - in
     - 1
     - lookup result ready
   * - ``m_axis_res_tdata``
     - out
     - 128
     - lookup result, one per beat
   * - ``s_axi_awid``, ``s_axi_arid``
     - in
     - 4
     - transaction ID
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 16
     - byte address
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - in
     - 8
     - burst length minus one
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - in
     - 3
     - must be 3 (8 bytes per beat)
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - in
     - 2
     - must be 1 (INCR)
   * - ``s_axi_awlock``, ``s_axi_arlock``
     - in
     - 1
     - ignored
   * - ``s_axi_awcache``, ``s_axi_arcache``
     - in
     - 4
     - ignored
   * - ``s_axi_awprot``, ``s_axi_arprot``
     - in
     - 3
     - ignored
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axi_wdata``
     - in
     - 64
     - write data
   * - ``s_axi_wstrb``
     - in
     - 8
     - write byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - last write beat
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axi_bid``
     - out
     - 4
     - write response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - write response
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axi_rid``
     - out
     - 4
     - read data ID
   * - ``s_axi_rdata``
     - out
     - 64
     - read data
   * - ``s_axi_rresp``
     - out
     - 2
     - read response
   * - ``s_axi_rlast``
     - out
     - 1
     - last read beat
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1
     - read data handshake
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 12
     - register byte address
   * - ``s_axil_awprot``, ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - write response, always OKAY
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - read response, always OKAY
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake
   * - ``irq``
     - out
     - 1
     - interrupt, level, high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set

Reset and initialization
------------------------

The block has one clock and one reset, so a reset always covers the whole block. There is no soft
reset and no register that restarts init. A cycle is in
reset when ``rst_n`` is sampled low at the rising edge that starts it. Cycle 0 is the first cycle
after reset, the one that starts at the first rising edge at which ``rst_n`` is sampled high. In
reset every ready and valid output and ``irq`` are low, so no port accepts a transfer. The ready
and valid outputs also follow ``rst_n`` within a cycle, so in the cycle at whose ending edge
``rst_n`` is sampled low they drop as soon as ``rst_n`` falls, and no transfer completes at an edge
that resets the block. A result held on ``m_axis_res`` in that cycle is discarded with the FIFO.

Reset discards all lookups in flight, all results in the output FIFO, all queued commands and
completions, the partly written descriptor, the error log, the deferred-free queue and every AXI
transaction in progress. Your AXI masters must be reset with the block. Registers take the reset
values in the register map, sequence numbers restart at 0, the epoch restarts at 0, and the
allocators restart with every block free. The table RAMs are not reset. Instead, an init sweep
writes every word of every table RAM and allocator bitmap with zero data and valid check bits,
address k in cycle k, all RAMs in parallel. Zero is the empty value of every table, so after init
there is no route, rule or group, every next hop is invalid, the range tables and group patterns
are zero and the overflow array and both stashes are empty.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Port
     - First transfer
   * - AXI4-Lite
     - accepted from cycle 0
   * - AXI4 command and completion windows
     - AW and AR accepted from cycle 0, and the W beats of a burst from the cycle after its AW
       handshake. Up to 32 descriptors are queued, and the dispatcher starts none until init is
       done
   * - ``s_axis_req``
     - ``s_axis_req_tready`` is first high in cycle D + 1, where D is the depth of the deepest table
       RAM (262,144 in the default build, 16,384 at 1/16 scale, 1,024 in the small build, and
       524,288 for the root block of any build with 1,024 VRFs).
       ``STATUS.INIT_DONE`` reads 1 from the same cycle
   * - ``m_axis_res``
     - ``m_axis_res_tvalid`` stays low until the first result

``INIT_PROGRESS`` counts the addresses written by the sweep, up to D.

Lookups
-------

Request
~~~~~~~

``s_axis_req_tdata`` carries one ``apl_request_t`` per beat. IPv4 addresses sit in the low 32 bits
of their fields, and the upper 96 bits are ignored for IPv4. Reserved bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - tag
     - returned unchanged in the result
   * - [25:16]
     - vrf
     - VRF. A value at or above the VRF count is a bad VRF
   * - [26]
     - family
     - 0 IPv4, 1 IPv6
   * - [31:27]
     - reserved
     -
   * - [159:32]
     - src_addr
     - source address
   * - [287:160]
     - dst_addr
     - destination address, the route key
   * - [303:288]
     - src_port
     - L4 source port
   * - [319:304]
     - dst_port
     - L4 destination port
   * - [327:320]
     - protocol
     - IP protocol
   * - [333:328]
     - dscp
     - DSCP
   * - [339:334]
     - tcp_flags
     - FIN bit 334, SYN 335, RST 336, PSH 337, ACK 338, URG 339
   * - [340]
     - ingress_port
     - ingress port
   * - [343:341]
     - reserved
     -
   * - [359:344]
     - flow_hash
     - selects the ECMP bucket
   * - [383:360]
     - reserved
     -

Result
~~~~~~

``m_axis_res_tdata`` carries one ``apl_result_t`` per beat.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - tag
     - request tag
   * - [17:16]
     - action
     - 0 forward, 1 drop, 2 trap
   * - [21:18]
     - reason
     - 0 next hop, 1 ECC, 2 ACL deny, 3 ACL trap, 4 bad VRF, 5 route miss, 6 group invalid,
       7 next hop invalid
   * - [22]
     - acl_hit
     - a rule matched
   * - [23]
     - host_hit
     - the IPv6 host table gave the route
   * - [24]
     - ecmp
     - the route result was an ECMP group
   * - [31:25]
     - reserved
     - zero
   * - [47:32]
     - next_hop
     - selected next-hop index
   * - [60:48]
     - rule_id
     - winning rule ID, zero without a hit
   * - [63:61]
     - reserved
     - zero
   * - [95:64]
     - next_hop_data
     - next-hop or miss data
   * - [107:96]
     - policer
     - policer index of the applied ACL action
   * - [108]
     - policer_valid
     -
   * - [122:109]
     - counter
     - counter index of the applied ACL action
   * - [123]
     - counter_valid
     -
   * - [127:124]
     - reserved
     - zero

Timing and flow control
~~~~~~~~~~~~~~~~~~~~~~~

A request accepted in cycle h gives a result whose ``m_axis_res_tvalid`` is first high in cycle
h + 44 when the output FIFO is empty and ``m_axis_res_tready`` is high. In a build whose
``BUILD_EXT_DEPTH`` reads 0 the latency is 41 cycles instead, and ``BUILD_LATENCY`` reads the
latency of the build. Results leave in request order, one per cycle at most.

Every result reaches the output FIFO one cycle before it can first be shown (cycle h + 43 at a
latency of 44). A result that reaches the FIFO while another is still in it is shown on
``m_axis_res`` in the cycle after that one leaves. When it reached the FIFO in the cycle before that
one left, it can be shown one cycle later.

Let A(t) be the number of requests accepted before cycle t and L(t) the number of results that
left ``m_axis_res`` before cycle t. After init, ``s_axis_req_tready`` is high in cycle t exactly
when A(t) - L(t) is below 64 or a result leaves in cycle t (``m_axis_res_tvalid`` and
``m_axis_res_tready`` both high). A request taken in such a cycle uses the credit of the leaving
result, so the count never exceeds 64 and no lookup is dropped. At most the latency less one
lookups (43) are between the intake and the output FIFO, so when all 64 credits are taken the FIFO
holds at least 21 results (24 with a latency of 41) and ``m_axis_res_tvalid`` is high. As a result
``s_axis_req_tready`` is high in every cycle after init in which ``m_axis_res_tready`` is high, at
any request rate and after any backpressure. With ``m_axis_res_tready`` held high the count stays
at the latency or less.

``m_axis_res_tready`` reaches ``s_axis_req_tready`` through a few gates (the leaving result's
credit in the result stage, then the intake's ready). Apart from ``rst_n``, which gates every
valid and ready output, this is the block's only combinational path from an input to an output.
The chip constraints give it the period less the input and output delays of the two ports (1,666
ps at 360 MHz with 555 ps on each side), and the layout units split it as described in
:doc:`implementation` (section Port delays). The consumer's ``m_axis_res_tready`` must not depend
combinationally on ``s_axis_req_tready``, because the two would then form a loop.

Outcome
~~~~~~~

The route result comes from the host table on a host hit (IPv6 /128), otherwise from the longest
matching IPv6 prefix of 65 to 127 bits under the destination's /64, and otherwise from the longest
match of up to 64 bits (32 for IPv4). This is the longest matching prefix of the lookup's VRF and
family. Its kind is a next-hop index or an ECMP group. The applied ACL action is the
winning rule's action, or the default ACL action when no rule matches. The selected next-hop index
is, in this order, the redirect index of an applied redirect action, the bucket's next-hop index
of a valid group, or the route's next-hop index. The result reports one outcome, the first that
applies:

.. list-table::
   :header-rows: 1
   :widths: 44 20 18 18

   * - Condition
     - Action
     - Reason
     - next_hop_data
   * - An uncorrectable ECC error in any word the lookup read
     - trap
     - ECC
     - 0
   * - Applied ACL action is deny
     - drop
     - ACL deny
     - 0
   * - Applied ACL action is trap
     - trap
     - ACL trap
     - 0
   * - vrf at or above the VRF count
     - ``MISS_ACTION``
     - bad VRF
     - ``MISS_DATA``
   * - No route and no redirect
     - ``MISS_ACTION``
     - route miss
     - ``MISS_DATA``
   * - Route is a group, no redirect, and the group index is at or above the group count, or
       its descriptor is not valid, or it has no member
     - ``MISS_ACTION``
     - group invalid
     - ``MISS_DATA``
   * - Selected index at or above the next-hop depth, or its entry not valid
     - ``MISS_ACTION``
     - next hop invalid
     - ``MISS_DATA``
   * - Otherwise
     - entry action
     - next hop
     - entry data

A bad VRF gives the miss action even when the ACL redirects. Every IPv6 lookup with a good VRF reads
both of its host home buckets and, with the extension, both of its anchor home buckets (see Hashes),
so an uncorrectable word in any of them traps the lookup whatever the word holds. A result with
reason ECC carries the tag, the action and the reason, and zero in every other field. Otherwise
``next_hop`` holds the selected index for the reasons next hop and next hop invalid, and zero for
the others. ``acl_hit`` and ``rule_id`` report the winning rule, the policer and counter fields come
from the applied ACL action, ``host_hit`` reports a host hit, and ``ecmp`` is set when the route
result was a group.

Hashes
~~~~~~

Two CRCs are used, both computed most significant bit first with the initial value all ones, no
reflection and no final XOR: CRC-32 with polynomial 0x04C11DB7 (check value 0x0376E6E7 over the
ASCII string "123456789") and CRC-32C with polynomial 0x1EDC6F41 (check value 0xFABBF0EA).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Table
     - Index
   * - ACL bucket table 0 of group g
     - low log2(buckets) bits of CRC-32 over (key AND pattern g) taken as 40 bytes, key bits
       [319:312] first
   * - ACL bucket table 1 of group g
     - the same with CRC-32C
   * - Host table way 0
     - low log2(buckets) bits of CRC-32 over {6 zero bits, vrf (10 bits), address (128 bits)}
       taken as 18 bytes, most significant byte first
   * - Host table way 1
     - the same with CRC-32C
   * - Anchor way 0
     - low log2(buckets) bits of CRC-32 over {6 zero bits, vrf (10 bits), address bits [127:64]}
       taken as 10 bytes, most significant byte first
   * - Anchor way 1
     - the same with CRC-32C

For example, an all-zero 40-byte input gives 0x7243C868 (CRC-32) and 0x44120565 (CRC-32C), and an
all-zero 18-byte input gives 0x4D0C2719 and 0xDB4C5B6C. For VRF 1 and the /64 2001:db8:0:1::/64
the anchor input is the bytes 00 01 20 01 0D B8 00 00 00 01, which give 0x150D7E98 (CRC-32) and
0xA5E974E4 (CRC-32C), so with the default build's 2,048 buckets per way the /64 has home bucket
1,688 in way 0 and 1,252 in way 1.

Commands
--------

Command and completion windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI4 slave has two windows. Every beat must be 8 bytes (size 3) in an INCR burst. A burst of
any other size or type is answered with SLVERR and has no effect.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Window
     - Addresses
     - Use
   * - Command
     - 0x0000 to 0x7FFF
     - write only. Reads return zero with SLVERR
   * - Completion
     - 0x8000 to 0xFFFF
     - read only. Writes are ignored and answered with SLVERR

Descriptors are 128 bytes. A write beat to the command window goes into a staging buffer at byte
offset address[6:0], honouring ``s_axi_wstrb``. The beat whose offset is 0x78 (the last 8 bytes)
pushes the staging buffer into the command queue and clears it to zero, so bytes you never write
are zero. You can write a descriptor in any order and in any number of bursts as long as the beat
at 0x78 comes last, and one burst can push several descriptors. The command queue holds 32
descriptors. When it is full, the pushing beat waits with ``s_axi_wready`` low until a slot is
free. Check ``CMD_SPACE`` before writing to avoid holding the bus. The read channel works
independently of the write channel, so completions can still be read while a push waits.

Hardware gives each pushed descriptor the next 16-bit sequence number (starting at 0 after reset
and wrapping) and writes it into the descriptor's seq field. ``CMD_NEXT_SEQ`` shows the number
the next push will get.

Completion records are 32 bytes. A read beat from the completion window returns bytes
address[4:0] to address[4:0] + 7 of the oldest record. The beat at offset 0x18 (the last 8 bytes)
pops the record once it has been transferred. A burst of 16 beats therefore reads four records.
While the completion queue is empty, a read beat returns zero with SLVERR and pops nothing, so
read ``CPL_COUNT`` first. The completion queue holds 64 records. While it is full, commands wait
and lookups continue.

Multi-byte fields are little endian, and bit b of a field at byte offset o is bit b mod 8 of byte
o + floor(b / 8). The descriptor as a whole is the 1024-bit vector whose byte i is bits
[8i+7:8i]. Where a field is named by a struct in ``apl_pkg``, struct bit 0 is the field's
bit 0. A one-bit field uses bit 0 of its byte and ignores the rest. Other fields are checked at
their full width, and bytes not listed are ignored.

Descriptor header
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Meaning
   * - 0
     - opcode
     - ``apl_opcode_e``
   * - 1
     - flags
     - bit 0 ZERO_LANES (audit write and repair only), other bits ignored
   * - 2 to 3
     - seq
     - written by hardware at push, the software value is ignored
   * - 4 to 15
     - reserved
     - ignored

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Opcode
     - Value
     - Served by
     - Effect on success
   * - ``OpNop``
     - 0x00
     - sequencer
     - none
   * - ``OpFence``
     - 0x01
     - sequencer
     - completes after every earlier command has completed and every deferred free has returned
       to its allocator
   * - ``OpRouteInsert``
     - 0x10
     - route engine
     - adds the prefix with its route word
   * - ``OpRouteReplace``
     - 0x11
     - route engine
     - changes the route word of a present prefix
   * - ``OpRouteDelete``
     - 0x12
     - route engine
     - removes the prefix, which re-exposes its covering route
   * - ``OpNextHopWrite``
     - 0x20
     - ECMP manager
     - writes one next-hop entry (valid 0 removes it)
   * - ``OpGroupCreate``
     - 0x21
     - ECMP manager
     - creates a group with its first members
   * - ``OpGroupDelete``
     - 0x22
     - ECMP manager
     - makes the group invalid and frees its buckets
   * - ``OpMemberAdd``
     - 0x23
     - ECMP manager
     - adds a member
   * - ``OpMemberRemove``
     - 0x24
     - ECMP manager
     - removes a member
   * - ``OpMemberSwap``
     - 0x25
     - ECMP manager
     - replaces a member by another in all its buckets
   * - ``OpRuleInsert``
     - 0x30
     - ACL engine
     - adds a rule
   * - ``OpRuleDelete``
     - 0x31
     - ACL engine
     - removes a rule
   * - ``OpGroupPattern``
     - 0x32
     - ACL engine
     - sets the mask pattern of an ACL group
   * - ``OpRangeWrite``
     - 0x33
     - ACL engine
     - writes one entry of the shadow range table
   * - ``OpRangeSwap``
     - 0x34
     - ACL engine
     - copies the shadow range table into the active one
   * - ``OpAuditRead``
     - 0x40
     - table owner
     - returns one lane of one table word
   * - ``OpAuditWrite``
     - 0x41
     - table owner
     - commits one lane of one table word
   * - ``OpAuditRepair``
     - 0x42
     - table owner
     - commits one lane of one table word if the word is still uncorrectable

The route engine owns tables 0 to 19, the host stash (43) and tables 44 to 61, the ECMP manager
tables 20 to 22, and the ACL engine tables 23 to 42.

Route commands
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 16 to 17
     - vrf
     - below the VRF count
   * - 18
     - family
     - 0 IPv4, 1 IPv6
   * - 19
     - length
     - 0 to 32 for IPv4, 0 to 128 for IPv6
   * - 20 to 21
     - index
     - next-hop index or group, insert and replace only
   * - 22
     - kind
     - one-bit field in bit 0, 0 next hop and 1 ECMP group, insert and replace only
   * - 32 to 47
     - prefix
     - address in the request layout (IPv4 in bits [31:0]). Bits beyond the length are ignored

A prefix is identified by VRF, family, length and its first length bits. An IPv6 prefix of length
128 goes to the host table, a length of 65 to 127 to the anchor table and its extension trie, and
lengths 0 to 64 go to the trie.

Next-hop and ECMP commands
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 14 20 42

   * - Opcode
     - Bytes
     - Field
     - Meaning
   * - ``OpNextHopWrite``
     - 16 to 17
     - index
     - below the next-hop depth
   * -
     - 18
     - valid
     -
   * -
     - 19
     - action
     - 0 forward, 1 drop, 2 trap
   * -
     - 20 to 23
     - data
     - 32-bit next-hop data
   * - ``OpGroupCreate``
     - 16 to 17
     - group
     - below the group count
   * -
     - 18
     - wide
     - 1 for 256 buckets (only where the largest group is 256), 0 for 64
   * -
     - 19
     - count
     - m, 1 to 48 and at most the bucket count
   * -
     - 32 + 2i to 33 + 2i
     - member i
     - next-hop index, i = 0 to m - 1, all different
   * - ``OpGroupDelete``
     - 16 to 17
     - group
     -
   * - ``OpMemberAdd``, ``OpMemberRemove``
     - 16 to 17
     - group
     -
   * -
     - 20 to 21
     - member
     - next-hop index
   * - ``OpMemberSwap``
     - 16 to 17
     - group
     -
   * -
     - 20 to 21
     - old member
     -
   * -
     - 22 to 23
     - new member
     -

Member next-hop indices must be below the next-hop depth, but their entries need not be valid.

ECMP buckets
~~~~~~~~~~~~

A group of N buckets (64 or 256) with m members is a map from bucket to next-hop index, and a
member is present when it holds at least one bucket. Every change follows a fixed rule, so your
model reproduces the map exactly.

* Create fills bucket b with member b mod m, members numbered in the order given.
* Member add gives the new member floor(N / (m + 1)) buckets, one at a time. Each is taken from
  the member with the highest bucket count at that moment (ties go to the lowest next-hop index),
  and it is that member's highest-numbered bucket.
* Member remove hands each of the removed member's buckets, in ascending bucket order, to the
  remaining member with the lowest bucket count at that moment (ties go to the lowest next-hop
  index).
* Member swap puts the new member in every bucket of the old one.

A lookup takes bucket flow_hash[7:0] of a 256-bucket group and flow_hash[5:0] of a 64-bucket group.

Member command time
~~~~~~~~~~~~~~~~~~~

The ECMP manager takes one command at a time, and a member command holds the commit order of the
queue while it runs. The table gives the most cycles from the cycle a command is accepted to the
cycle it requests its commit, for a command that returns OK while every bank and allocator cycle
is free. N is the group's bucket count and c the create count. For the other commands t is the
number of buckets of the command's member (the old member of a swap), n = N - t, m is the number
of other members, and s = floor(N / (m + 1)).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Command
     - Cycles to the commit request
   * - ``OpGroupCreate``
     - 6c + N + N/8 + 120
   * - ``OpGroupDelete``
     - 40
   * - ``OpMemberSwap``
     - 2N + 5n + N/8 + 120
   * - ``OpMemberAdd``
     - 6N + N/8 + s × max(m, 3) + 120
   * - ``OpMemberRemove``
     - N + 5n + N/8 + 120, plus N + m when m is at least 3, or 3t when m is 1 or 2

Acceptance and the commit request do not show at the ports, but each is a fixed number of cycles
from a cycle that does. After init, a command pushed into an empty command queue while no command
is in progress is accepted 4 cycles after its pushing beat (the beat at offset 0x78). A commit
request made while the command has its turn, the completion queue is not full and the epoch can
advance (Antipolo-LPM architecture, section Commits, tokens and epochs) is granted in the cycle
after it. It is granted 2 cycles after it when the command's last free was taken in the cycle
before the request. The token enters in the first cycle after the grant in which ``s_axis_req``
accepts no request, and the completion is counted in ``CPL_COUNT`` 2 cycles after that cycle.
Under these conditions the completion of a command in the table is counted in ``CPL_COUNT`` at
most the table's value plus 9 cycles after its pushing beat. A member remove that takes the pool
reserve is the exception, because it commits twice.

A member command on a 256-bucket group takes at most about 2,200 cycles, so route and ACL commands
queued behind it commit that much later.

ACL commands
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 20 44

   * - Opcode
     - Bytes
     - Field
     - Meaning
   * - ``OpRuleInsert``
     - 16 to 17
     - rule_id
     - below the rule count
   * -
     - 18 to 19
     - priority
     - lower value wins
   * -
     - 20
     - action
     - 0 permit, 1 deny, 2 redirect, 3 trap
   * -
     - 21
     - index flags
     - bit 0 policer_valid, bit 1 counter_valid
   * -
     - 22 to 23
     - redirect
     - next-hop index, below the next-hop depth for a redirect
   * -
     - 24 to 25
     - policer
     - below 4,096
   * -
     - 26 to 27
     - counter
     - below 16,384
   * -
     - 32 to 71
     - value
     - 320 bits in the ``apl_acl_key_t`` layout
   * -
     - 72 to 111
     - mask
     - 320 bits, a set bit is compared
   * - ``OpRuleDelete``
     - 16 to 17
     - rule_id
     -
   * - ``OpGroupPattern``
     - 16
     - group
     - below the ACL group count
   * -
     - 32 to 71
     - pattern
     - 320 bits in the ``apl_acl_key_t`` layout
   * - ``OpRangeWrite``
     - 16
     - field
     - 0 source port, 1 destination port
   * -
     - 17
     - entry
     - 0 to 63
   * -
     - 18
     - valid
     -
   * -
     - 20 to 21
     - boundary
     - lowest port of the region
   * -
     - 22 to 23
     - labels
     - 16-bit label mask of the region
   * - ``OpRangeSwap``
     - 16
     - field
     - 0 source port, 1 destination port

A rule matches a lookup when (key AND mask) equals (value AND mask), and among matching rules the
lowest priority wins, then the lowest rule ID. The range matcher gives a port the labels of the
highest-numbered valid entry whose boundary is at most the port, or zero when there is none.
Placement, the group order and the overflow array are described in :doc:`architecture`. A rule
in a group can be moved to its home bucket in the group's other table by the cuckoo chain of a
later insert, and a rule in the overflow array stays in its entry until it is deleted.

Audit commands
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bytes
     - Field
     - Meaning
   * - 16
     - table
     - table id, ``apl_table_t``
   * - 17
     - lane
     - SECDED lane of the word, below the table's lane count given below
   * - 20 to 23
     - address
     - word address, below the table depth
   * - 32 to 47
     - data
     - lane data (write and repair)

Lane k is the k-th SECDED lane of the word, and its data sits at bit 0 of the 128-bit data field.
Bits above the lane width read as zero and are ignored on write. The lane widths, table ids and
word formats are in :doc:`architecture`. A table built with slices splits each slice into lanes of
its own, so no lane crosses a slice. The ACL bucket tables have 24 lanes (lanes 6s to 6s + 5 in
slot s), the host ways 5, the anchor ways 6, the overflow array 6, the host and anchor stashes 2
each and every other table 1. The flop tables (range tables 40 and 41, overflow 42, host stash 43,
anchor stash 46) can be read but not written by audit. A range-table read returns the active copy.

The anchor ways (44, 45) are ``BUILD_ANCHOR_BUCKETS`` deep, the anchor stash (46) holds 8 entries,
and extension bank k (table 45 + k, k = 2 to 16) is ``BUILD_EXT_DEPTH`` deep. A build whose
``BUILD_EXT_DEPTH`` reads 0 contains none of tables 44 to 61. The route engine serves the audits of
tables 44 to 61 in queue order with its route commands.

An audit read returns the lane's corrected data and the lane's ECC status in the completion. For an
uncorrectable lane it returns the stored data bits as they are.

An audit write or repair reads the whole word at its turn. With ZERO_LANES clear, the other lanes
keep their corrected data, and if another lane is uncorrectable the command changes nothing and
completes with ECC_ERROR. With ZERO_LANES set, the other lanes are written as zero. The new word is
then committed with fresh check bits. A repair commits only when some lane of the word is
uncorrectable at its turn, and otherwise completes with NOT_REPAIRED. The plain audit write commits
unconditionally, so use it only with updates stopped. An audit write changes that word and
nothing else, with the exception of an anchor way word described below.

Repairing an anchor bucket
~~~~~~~~~~~~~~~~~~~~~~~~~~

An anchor entry holds pointers into the extension banks and the result table that you cannot
rebuild from audit data. An audit write or repair of an anchor way word (table 44 or 45) therefore
commits the word with the valid bit of all four of its entries clear, whatever lane data you give.
From that command's version on, every long prefix (IPv6 /65 to /127) of each /64 whose anchor entry
was in the bucket is absent, and lookups under those /64s are answered by the host table and the
walk alone. The extension nodes and result arrays of those /64s stay allocated until reset, as lost
blocks.

To restore the routes after such a repair:

1. Find the /64s of your route table that have long prefixes and whose home bucket in the repaired
   way (see Hashes) is the repaired address.
2. Insert every long prefix of those /64s again. A /64 whose entry was in its other way or in the
   stash has kept its prefixes, and their inserts complete with EXISTS, so the statuses also tell
   you which /64s had their entry in the bucket.

Completion record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - seq
     - sequence number of the command
   * - [23:16]
     - opcode
     - opcode of the command, as written
   * - [27:24]
     - status
     - ``apl_status_e``
   * - [29:28]
     - ecc
     - audit read: 0 clean, 1 corrected, 2 uncorrectable. Zero for every other command
   * - [127:30]
     - reserved
     - zero
   * - [255:128]
     - data
     - audit read: the lane data. Zero for every other command

Statuses
~~~~~~~~

A command whose status is not OK changes nothing that a lookup can see and leaves the free counts as
they were. When several conditions hold, the first in this order is returned: BAD_COMMAND,
UNSUPPORTED_LENGTH, ECC_ERROR, then NOT_FOUND, EXISTS, GROUP_NOT_EMPTY or NOT_REPAIRED, then
TABLE_FULL. The one BAD_COMMAND that depends on table contents, the removal of a group's last
member, is checked after NOT_FOUND. ECC_ERROR is returned when a word that the command has to read
is uncorrectable. For a route command on a prefix of up to 64 bits those words are the path from the
root to the prefix's node and every node and result array the command copies. For a /128 command
they are its two home buckets, and for an insert of an absent route also every bucket that its
placement search reads. A command on an IPv6 prefix of 65 to 127 bits reads its two anchor home
buckets and the anchor stash, which has no check bits. Under a trie entry it also reads the
extension nodes on the path to the prefix and every node and result array it copies, and a delete
that leaves one long prefix under the /64 reads the nodes and the result entry of that prefix. An
insert that needs a new anchor entry also reads every bucket that its placement search reads. Every
command returns OK when no condition in the table holds.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Opcode
     - Status
     - Returned when
   * - any
     - BAD_COMMAND (7)
     - the opcode is not in ``apl_opcode_e``
   * - ``OpNop``, ``OpFence``
     - OK (0)
     - always
   * - ``OpRouteInsert``
     - BAD_COMMAND
     - vrf at or above the VRF count, length above 32 (IPv4) or 128 (IPv6), index at or above
       the next-hop depth (kind 0) or the group count (kind 1)
   * -
     - UNSUPPORTED_LENGTH (3)
     - IPv6 length 65 to 127 in a build whose ``BUILD_EXT_DEPTH`` reads 0
   * -
     - ECC_ERROR (6)
     - a word it reads is uncorrectable
   * -
     - EXISTS (1)
     - the prefix is present
   * -
     - TABLE_FULL (4)
     - an allocator has no block outside its reserve and no free pending, a /128 finds no place in
       the host table and stash, or a long prefix under a /64 without an anchor entry finds no place
       in the anchor ways and stash
   * - ``OpRouteReplace``
     - BAD_COMMAND, UNSUPPORTED_LENGTH, ECC_ERROR
     - as for insert
   * -
     - NOT_FOUND (2)
     - the prefix is absent
   * - ``OpRouteDelete``
     - BAD_COMMAND, UNSUPPORTED_LENGTH, ECC_ERROR
     - as for insert, without the index check
   * -
     - NOT_FOUND
     - the prefix is absent
   * - ``OpNextHopWrite``
     - BAD_COMMAND
     - index at or above the next-hop depth, action above 2
   * - ``OpGroupCreate``
     - BAD_COMMAND
     - group at or above the group count, wide set where the largest group is 64, count 0,
       above 48 or above the bucket count, a member at or above the next-hop depth, two equal
       members
   * -
     - ECC_ERROR
     - the descriptor is uncorrectable
   * -
     - EXISTS
     - the group is valid
   * -
     - TABLE_FULL
     - the pool has no block outside its reserve and no free pending
   * - ``OpGroupDelete``
     - BAD_COMMAND
     - group at or above the group count
   * -
     - ECC_ERROR
     - the descriptor is uncorrectable
   * -
     - NOT_FOUND
     - the group is not valid
   * - ``OpMemberAdd``
     - BAD_COMMAND
     - group or member out of range
   * -
     - ECC_ERROR
     - the descriptor or a bucket word is uncorrectable
   * -
     - NOT_FOUND
     - the group is not valid
   * -
     - EXISTS
     - the member is present
   * -
     - TABLE_FULL
     - the group already has as many members as buckets, or the pool has no block outside its
       reserve and no free pending
   * - ``OpMemberRemove``
     - BAD_COMMAND
     - group or member out of range, or the member is the group's last one
   * -
     - ECC_ERROR, NOT_FOUND
     - as for member add, NOT_FOUND also when the member is absent
   * - ``OpMemberSwap``
     - BAD_COMMAND, ECC_ERROR
     - as for member add
   * -
     - NOT_FOUND
     - the group is not valid or the old member is absent
   * -
     - EXISTS
     - the new member is present
   * -
     - TABLE_FULL
     - the pool has no block outside its reserve and no free pending
   * - ``OpRuleInsert``
     - BAD_COMMAND
     - rule_id at or above the rule count, action above 3, redirect at or above the next-hop depth
       with action 2, policer or counter out of range
   * -
     - ECC_ERROR
     - the rule table entry, a bucket it reads or the entry of a rule it moves is uncorrectable
   * -
     - EXISTS
     - the rule ID is present
   * -
     - TABLE_FULL
     - the rule fits no group and the overflow array is full
   * - ``OpRuleDelete``
     - BAD_COMMAND
     - rule_id at or above the rule count
   * -
     - ECC_ERROR
     - the rule table entry or the slot is uncorrectable
   * -
     - NOT_FOUND
     - the rule ID is absent
   * - ``OpGroupPattern``
     - BAD_COMMAND
     - group at or above the ACL group count
   * -
     - GROUP_NOT_EMPTY (5)
     - the group holds a rule
   * - ``OpRangeWrite``
     - BAD_COMMAND
     - field above 1, entry above 63
   * - ``OpRangeSwap``
     - BAD_COMMAND
     - field above 1
   * - ``OpAuditRead``
     - BAD_COMMAND
     - table id not present in this build, address at or above its depth, lane out of range
   * - ``OpAuditWrite``
     - BAD_COMMAND
     - as for audit read, or a flop table
   * -
     - ECC_ERROR
     - ZERO_LANES clear and another lane of the word is uncorrectable
   * - ``OpAuditRepair``
     - BAD_COMMAND, ECC_ERROR
     - as for audit write
   * -
     - NOT_REPAIRED (8)
     - no lane of the word is uncorrectable

A rule insert that names a rule ID whose delete is still in deferred free waits for it and never
returns EXISTS for that reason. A rule delete whose slot no longer holds the rule (after an audit
write) still completes with OK.

A bucket word of an insert's chain can become uncorrectable while the insert runs, after some of
its moves are written. The insert then completes with ECC_ERROR and does not place the rule. The
moves already written stay, and the older copy of the rule moved last is cleared, so every moved
rule is held in one slot and audit reads of the chain's buckets show the new placement. A lookup
sees the same rules as before the insert.

Registers
---------

The AXI4-Lite registers are 32 bits wide. Undefined addresses read as zero and ignore writes.
Writes honour ``s_axil_wstrb``. Every response is OKAY. A write is applied in the cycle after the
later of its AW and W transfers, and ``s_axil_bvalid`` rises in the cycle after that.

The ``BUILD_`` registers read the parameters of the build, after any override define (see
Build parameters in :doc:`architecture`). Software should size its tables from them rather than
from a build name. ``BUILD_VRF_COUNT`` reads 1 to 1,024, ``BUILD_ACL_GROUPS`` 2 to 8,
``BUILD_ECMP_MAX_BUCKETS`` 64 or 256, and each ``BUILD_NODE_DEPTH``\ s and ``BUILD_EXT_DEPTH`` a
power of two from 32 to 131,072, or 0 for ``BUILD_EXT_DEPTH`` in a build without the long-prefix
extension.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x41504C4D
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major [31:16], minor [15:0]
   * - 0x010
     - ``BUILD_VRF_COUNT``
     - RO
     - build
     - VRF count
   * - 0x014
     - ``BUILD_RESULT_DEPTH``
     - RO
     - build
     - result table depth
   * - 0x018
     - ``BUILD_HOST_BUCKETS``
     - RO
     - build
     - buckets per host way
   * - 0x01C
     - ``BUILD_NEXT_HOP_DEPTH``
     - RO
     - build
     - next-hop table depth
   * - 0x020
     - ``BUILD_ECMP_GROUPS``
     - RO
     - build
     - ECMP group count
   * - 0x024
     - ``BUILD_ECMP_MAX_BUCKETS``
     - RO
     - build
     - 64 or 256
   * - 0x028
     - ``BUILD_ACL_GROUPS``
     - RO
     - build
     - ACL group count
   * - 0x02C
     - ``BUILD_ACL_BUCKETS``
     - RO
     - build
     - buckets per ACL bucket table
   * - 0x030
     - ``BUILD_ACL_RULES``
     - RO
     - build
     - rule count
   * - 0x034
     - ``BUILD_ACL_OVERFLOW``
     - RO
     - build
     - overflow entries
   * - 0x038
     - ``BUILD_LATENCY``
     - RO
     - build
     - lookup latency in cycles (see Timing and flow control)
   * - 0x03C
     - ``BUILD_QUEUES``
     - RO
     - 0x10404020
     - command queue [7:0] (32), completion queue [15:8] (64), deferred-free queue [23:16] (64),
       error log [31:24] (16)
   * - 0x040 + 4(s-1)
     - ``BUILD_NODE_DEPTH``\ s
     - RO
     - build
     - depth of node bank s, s = 1 to 14
   * - 0x080
     - ``STATUS``
     - RO
     - 0
     - [0] INIT_DONE, [1] IDLE (command queue empty, no command in progress, deferred-free queue
       empty)
   * - 0x084
     - ``INIT_PROGRESS``
     - RO
     - 0
     - addresses written by the init sweep, up to the deepest table depth
   * - 0x090
     - ``CMD_SPACE``
     - RO
     - 32
     - free command queue slots. A descriptor takes a slot at its pushing beat and frees it 2
       cycles after its engine, or the dispatcher for its own commands, accepts it
   * - 0x094
     - ``CMD_NEXT_SEQ``
     - RO
     - 0
     - [15:0] sequence number of the next pushed descriptor
   * - 0x098
     - ``CPL_COUNT``
     - RO
     - 0
     - records waiting in the completion queue
   * - 0x09C
     - ``CPL_NEXT_SEQ``
     - RO
     - 0
     - [15:0] sequence number of the next completion to be posted. It advances in the cycle the
       record is counted in ``CPL_COUNT``
   * - 0x0A0
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt sources, see below
   * - 0x0A4
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x0B0
     - ``ECC_SINGLE_COUNT``
     - RO, write clears
     - 0
     - words read with a corrected error, saturating
   * - 0x0B4
     - ``ECC_DOUBLE_COUNT``
     - RO, write clears
     - 0
     - words read with an uncorrectable error, saturating
   * - 0x0B8
     - ``ERRLOG_STATUS``
     - RO, write clears [31:16]
     - 0
     - [4:0] entries in the log, [31:16] entries dropped (saturating)
   * - 0x0BC
     - ``ERRLOG_HEAD``
     - RO
     - 0
     - oldest entry: [19:0] address, [25:20] table or allocator id, [27:26] source, [31] valid
   * - 0x0C0
     - ``ERRLOG_POP``
     - WO
     - 0
     - writing 1 to bit 0 removes the oldest entry
   * - 0x0C4
     - ``EPOCH``
     - RO
     - 0
     - [1:0] current epoch, [7:4] busy bits, [22:16] deferred-free queue level, [24] HOLD (a commit
       waits for the epoch or for deferred-free room)
   * - 0x0C8
     - ``ALLOC_LOST``
     - RO
     - 0
     - bit a set when allocator a has lost a bitmap word, until reset
   * - 0x0D0
     - ``MISS_ACTION``
     - RW
     - 1
     - [1:0] action of the miss outcomes (0 forward, 1 drop, 2 trap)
   * - 0x0D4
     - ``MISS_DATA``
     - RW
     - 0
     - next_hop_data of the miss outcomes
   * - 0x0D8
     - ``ACL_DEFAULT_ACTION``
     - RW
     - 0
     - [1:0] action (0 permit, 1 deny, 2 redirect, 3 trap), [2] policer_valid, [3] counter_valid,
       [31:16] redirect next-hop index
   * - 0x0DC
     - ``ACL_DEFAULT_INDEX``
     - RW
     - 0
     - [11:0] policer, [29:16] counter
   * - 0x0E0
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - [15:0] cycles between scrub reads of each bank, 0 off. Values 1 and 2 act as 3
   * - 0x0E4
     - ``ACL_RULES_USED``
     - RO
     - 0
     - rule IDs present in the rule table or waiting in deferred free
   * - 0x0E8
     - ``ACL_OVERFLOW_USED``
     - RO
     - 0
     - ACL overflow entries holding a rule
   * - 0x0F0
     - ``ECC_INJECT``
     - RW
     - 0
     - [0] GO, [1] SKIPPED (RO), [3:2] bits to invert (1 or 2), [12:8] lane, [21:16] target,
       [24] ALLOCATOR (target is an allocator id)
   * - 0x0F4
     - ``ECC_INJECT_ADDR``
     - RW
     - 0
     - [19:0] word address, for an allocator {size class [19:17], word index [16:0]} as in the
       error log
   * - 0x0F8
     - ``BUILD_EXT_DEPTH``
     - RO
     - build
     - depth of each extension bank, 0 in a build without IPv6 prefixes of 65 to 127 bits
   * - 0x0FC
     - ``BUILD_ANCHOR_BUCKETS``
     - RO
     - build
     - buckets per anchor way, 0 when ``BUILD_EXT_DEPTH`` reads 0
   * - 0x400 + 32a + 4c
     - ``FREE_COUNT``
     - RO
     - see below
     - [19:0] free blocks of size class c (0 to 5) in allocator a (0 to 31)

A write to ``ECC_SINGLE_COUNT`` or ``ECC_DOUBLE_COUNT`` clears it, and a write to ``ERRLOG_STATUS``
clears the dropped count. A write of 3 to ``MISS_ACTION`` leaves the register unchanged.

.. list-table:: ``IRQ_STATUS`` bits
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set when
   * - 0
     - COMPLETION
     - a completion is posted
   * - 1
     - INIT_DONE
     - the init sweep finishes
   * - 2
     - ECC_SINGLE
     - a corrected error is counted
   * - 3
     - ECC_DOUBLE
     - an uncorrectable error is counted
   * - 4
     - LOG_DROP
     - an error log entry is dropped
   * - 5
     - ALLOC_LOST
     - an allocator loses a bitmap word

An event sets its bit in the cycle after the event, which is the cycle the event shows in the
other registers. COMPLETION is set in the cycle the record is counted in ``CPL_COUNT``, INIT_DONE
with ``STATUS.INIT_DONE``, ECC_SINGLE, ECC_DOUBLE and LOG_DROP with their counts, and ALLOC_LOST
with the ``ALLOC_LOST`` register. Writing 1 to a bit clears it. A written value of ``IRQ_STATUS``
or ``IRQ_ENABLE`` holds from the cycle in which ``s_axil_bvalid`` rises, and a bit that an event
sets in that same cycle stays set. ``irq`` follows both registers in the same cycle.

Error log
~~~~~~~~~

The error log holds 16 entries, one per uncorrectable error, with the table id, the address and the
source (0 lookup, 1 maintenance, 2 scrub, 3 allocator). An allocator entry holds the allocator id
in the table field and {size class [19:17], word index [16:0]} in the address field. Errors of one
cycle are logged in ascending table id order, allocator errors last. Only the first error of a
cycle is compared with the newest entry in the log (table, address and source), and it is not
logged again when it equals that entry. Any other error that finds the log full is dropped and
counted. For example, a root word and a short-B word with double-bit errors, both read by every
lookup, fill the log with 16 entries in 8 lookups, and each later lookup adds 2 to the dropped
count. Corrected errors are counted only.

Error injection
~~~~~~~~~~~~~~~

Writing ``ECC_INJECT`` with GO set starts one injection at ``ECC_INJECT_ADDR`` of the target table
(or allocator bitmap word, with ALLOCATOR set). The bank reads the stored word in a free cycle and
writes it back with data bit 0 (one bit) or data bits 0 and 1 (two bits) of the lane inverted. GO
reads 1 until the injection is done, which includes waiting for the commit of a word staged in the
target bank, and writes to ``ECC_INJECT`` and ``ECC_INJECT_ADDR`` are ignored while it does. SKIPPED
is set when the injection was dropped because the word was written in between, and cleared by the
next write with GO set. A lookup accepted after GO reads 0 sees the injected error.

A write with GO set starts nothing when its bits value is 0 or 3 or when the build cannot inject
its target, and GO and SKIPPED both read 0 after it. Such targets are the flop tables (40 to 43 and
46), table ids that the build does not contain (ACL bucket tables of groups past
``BUILD_ACL_GROUPS``, tables 44 to 61 when ``BUILD_EXT_DEPTH`` reads 0, and 62 and 63), allocator
16, and allocators that the build does not have (17 to 31 when ``BUILD_EXT_DEPTH`` reads 0). An
injection into a table or allocator that the build contains, but at an address at or above its
depth or at a lane the word does not have, changes nothing. GO then reads 1 for 8 cycles and
reads 0 with SKIPPED set from the ninth cycle on.

Free counts
~~~~~~~~~~~

Allocators 0 to 13 serve node banks 1 to 14 and allocators 17 to 31 extension banks 2 to 16, all
with classes 0 to 4 (1 to 16 nodes). Allocator 14 serves the result table with classes 0 to 5 (1 to
32 entries) and allocator 15 the bucket pool with classes 3 to 5 (8 to 32 pool words). Allocator 16
has no counts, and neither have allocators 17 to 31 in a build whose ``BUILD_EXT_DEPTH`` reads 0.
A count is the number of free blocks of that class that are not part of a larger free block. After
reset only the largest class is free: node or extension bank depth / 16, result depth / 32 and
group count + 8. Counts of classes or allocators that do not exist read as zero. After every route
and group has been deleted and a fence has completed, every count is back at its reset value,
unless ``ALLOC_LOST`` is set or an anchor bucket has been cleared by an audit write or repair. In
the same way, ``ACL_RULES_USED`` and ``ACL_OVERFLOW_USED`` read zero once every rule has been
deleted and a fence has completed.

Ordering
--------

Versions
~~~~~~~~

Number the states of the tables by command. Version 0 is the state after init, and version k is
the state after the command with the k-th completion, in sequence order. A command that fails or
only reads leaves the version unchanged. A command is complete from the cycle its record is
counted in ``CPL_COUNT``. At the ports you see two guarantees.

* Every result equals the model at some version between the last completion before its request
  and the first completion after its result.
* Results in order never go back in version.

More exactly, a lookup accepted in or after the cycle in which command k's completion is counted
sees command k, and a lookup whose result leaves before the completion of command k - 1 is counted
does not. A route command on an IPv6 prefix of 65 to 127 bits becomes visible at one commit, like
any other route command. The change of its anchor entry between inline and trie form and the cuckoo
moves of other anchor entries give every lookup the same result as the version before or after it. A
delete that restores an allocator reserve commits twice and can become visible some hundreds of
cycles before its completion, which the first guarantee allows. The register values ``MISS_ACTION``,
``MISS_DATA``, ``ACL_DEFAULT_ACTION`` and ``ACL_DEFAULT_INDEX`` are outside the versions. A lookup
uses the value in its merge cycle, so a lookup accepted after the register write response uses the
new value, a result that left before the write was issued used the old one, and a lookup in flight
during the write may use either.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Lookup and a commit
     - The lookup sees the command at every table it reads or at none, as stated above
   * - Lookup and the writes a command makes before its commit
     - No effect on any result. New arrays are unreachable, moved rules, host entries and anchor
       entries stay visible in at least one slot, shadow range entries are unused
   * - Lookup and the reuse of a freed block
     - No effect. A block is reused only after every lookup that could read it has left
   * - Two commands on one prefix, on prefixes that share nodes, or on long prefixes under one /64
     - Queue order. The second sees the first (an insert after an insert gives EXISTS)
   * - Commands on a long prefix and on a shorter or longer prefix that covers the same address
     - Queue order. A lookup takes the longest prefix present at its version, whichever table
       holds it
   * - A /128 or long-prefix delete, then an insert that takes the freed way slot or stash entry
     - Queue order. A lookup accepted before the delete's completion may still return the deleted
       route, and a lookup accepted after the insert's completion returns the new one
   * - Two commands on one rule ID
     - Queue order. An insert after a delete of the same ID waits until the ID is released, then
       succeeds
   * - Two commands on one ECMP group or next hop
     - Queue order
   * - Commands of two engines (for example a next-hop write, then a route to it)
     - Prepared in any order, committed and completed in queue order. No lookup sees the later
       command without the earlier one
   * - Group pattern and rule insert on one group
     - Queue order. A pattern change after a rule has joined the group gives GROUP_NOT_EMPTY
   * - Range write and lookup
     - No effect until a range swap of that field
   * - Range swap and lookup
     - As a commit. All labels of the field change at once
   * - Range write after a range swap
     - Queue order. The write goes into the shadow, which equals the new active table
   * - Fence and later commands
     - Later commands may be prepared, but none commits or completes before the fence
   * - Scrub and an update write on one word
     - The update wins. The scrub write-back is dropped when the word was written after the scrub
       read. When a stage or a slice write takes the bank's code-word register before the
       write-back, the scrubber reads the word again once the register is free
   * - Scrub and a maintenance read
     - No effect. The write-back goes ahead
   * - Scrub and a staged word in the same bank
     - Scrub reads go on. A correction found while the word is staged is made after its commit
   * - Scrub and lookup
     - No effect. Scrubs use free cycles and write back only corrected data
   * - Audit read and updates of that table
     - Queue order. The read returns the word after every earlier command and before every later
       one
   * - Audit write and updates of that table
     - Queue order. The write replaces the word even if an earlier update made it live, so stop
       updates before a plain audit write
   * - Audit repair and an update that rewrote the word
     - The repair finds the word correctable and completes with NOT_REPAIRED, changing nothing
   * - Audit write or repair of an anchor way word and long-prefix commands
     - Queue order. Later commands see every entry of the bucket cleared, so a delete of a prefix
       whose /64 had its entry there gives NOT_FOUND and an insert places a new entry
   * - Error injection and a write to the same word
     - The order is set by the bank's write-back, not by GO. A write before the injection's read is
       kept, and the injection lands on the new word. A stage or write that reaches the bank in
       the first 5 cycles in which GO reads 1 can go first, because the request takes that long
       to reach the deepest banks. In a table whose bank opens its port from the lookup slot's
       reservation (every table but the root, short, anchor way and result-stage tables) this
       window is 6 cycles. The injection then lands on the new word, after the commit for a stage.
       After the window such a table takes no maintenance request until GO reads 0, unless a word
       is staged, so a write offered meanwhile replaces the injected word later and SKIPPED stays
       clear. In the root, short, anchor way and result-stage tables, a write to a table without
       slices between the injection's read and its write-back wins, the injection is dropped and
       SKIPPED is set. Such a write after the write-back but while GO still reads 1 replaces the
       injected word, and SKIPPED stays clear. A stage, or a write to a table with slices, that
       arrives after the window waits there until GO reads 0
   * - Error injection and a staged word in the same bank
     - The injection waits for the commit of the staged word, then lands on the stored word. GO
       stays 1 until then
   * - Error injection and scrub
     - The scrubber waits until the injection is done and drops a pending write-back of that
       word. It then reads the word again, reports the injected error and corrects a single-bit one
   * - Register write (miss or default ACL action) and lookup
     - Order is free for lookups in flight, as stated above
   * - Command push and completion read on the AXI4 port
     - Independent. A read is served while a push waits for queue space
   * - Completion queue full, deferred-free queue full, or an epoch that cannot advance
     - Commands wait at their commit. Lookups are not affected
   * - Two lookups
     - Independent. Results leave in request order
   * - Reset and anything in progress
     - Everything in flight is discarded, as described under reset

Chenango-ACL interface specification
====================================

Chenango-ACL classifies one packet header per clock. It takes the first 128
bytes of a frame on an AXI4-Stream slave, builds a 308-bit five-tuple key,
looks the key up in NUM_TABLES exact-match tuple tables and one ternary
overflow array, and returns a 64-bit result on an AXI4-Stream master, one
result per header and in header order. Rules are written through an AXI4-Lite
slave as commands, and they take effect for traffic only at a generation
commit.

This note gives what is seen at the ports and registers, and it is the
reference for the testbench and the reference model.

Parameters
----------

=================  =======  =========  ==========================================
Parameter          Default  Range      Meaning
=================  =======  =========  ==========================================
NUM_TABLES         16       4 to 16    tuple tables
ROWS_PER_WAY       128      32 to 256  rows in each of the two ways of a table,
                                       a power of two
OVERFLOW_ENTRIES   64       16 to 64   entries in the ternary overflow array
=================  =======  =========  ==========================================

A table holds 8 x ROWS_PER_WAY rules (two ways, four slots a row). One default
build is shipped.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n``.

==================  ====  =====  ===============================================
Port                Dir   Width  Meaning
==================  ====  =====  ===============================================
clk                 in    1      600 MHz clock
rst_n               in    1      active-low asynchronous reset, released
                                 synchronously inside the block
s_hdr_tvalid        in    1      header beat valid
s_hdr_tready        out   1      header beat accepted
s_hdr_tdata         in    1024   first 128 bytes of the frame, byte i in
                                 bits [8i+7:8i]
s_hdr_tuser         in    26     [15:0] frame length in bytes, [25:16]
                                 ingress source port
m_res_tvalid        out   1      result valid
m_res_tready        in    1      result taken
m_res_tdata         out   64     result word
s_axil_*            --    --     AXI4-Lite slave, 12-bit address, 32-bit data
                                 (awvalid, awready, awaddr, wvalid, wready,
                                 wdata, wstrb, bvalid, bready, bresp,
                                 arvalid, arready, araddr, rvalid, rready,
                                 rdata, rresp)
irq                 out   1      level interrupt
==================  ====  =====  ===============================================

Every header beat is one packet. There is no tlast. Bytes past the frame
length are ignored, and a frame longer than 128 bytes is seen only through
its first 128 bytes (the window).

Header and result streams
-------------------------

The header channel follows AXI4-Stream rules. ``s_hdr_tready`` does not depend
on ``s_hdr_tvalid`` in the same cycle. It is low:

- while the block is in reset and until the table initialization after reset
  has ended (ROWS_PER_WAY + 3 cycles after reset release),
- when CREDIT_LIMIT headers have been accepted whose results the sink has not
  yet taken,
- for one cycle at a 256-cycle boundary of a free-running counter when the
  update engine has a table read waiting for a free pipeline slot.

CREDIT_LIMIT is 29. A result taken in one cycle frees its credit from the
next cycle on. The result channel follows AXI4-Stream rules:
``m_res_tvalid`` stays high and ``m_res_tdata`` stays stable until
``m_res_tready``. ``m_res_tvalid`` is low in reset.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

The pipeline depth is 28 cycles. A header accepted in cycle 0 has its result
valid in cycle 28 when no earlier result is waiting in the result queue, and
this holds for every header, malformed or not. When the sink has stalled
earlier, a header's result may wait behind earlier results, and its latency
is at most CREDIT_LIMIT + 1 = 30 cycles as long as the sink is ready
throughout that header's life. With the sink always ready and no update
activity, the block accepts a header in every cycle. Update activity takes at
most one cycle in 256, so the sustained rate is at least 255/256 headers per
cycle.

Result word
~~~~~~~~~~~

========  ===========  =========================================================
Bits      Field        Meaning
========  ===========  =========================================================
[13:0]    rule         rule index of the winning rule
[29:14]   priority     priority of the winning rule
[34:30]   source       table number 0 to 15, or 16 for the overflow array
[35]      hit          a rule matched
[36]      generation   generation tag the header was looked up with
[39:37]   class        exception class (see below), 0 for a well-formed header
[41:40]   action       0 classify, 1 permit, 2 drop, 3 trap
[63:42]   reserved     zero
========  ===========  =========================================================

When no rule matches, or when the action is not classify, the rule,
priority, source and hit fields are zero. For a well-formed header the action
is classify.

Key
---

The key is 308 bits. Fields are listed from the most significant bit.

==========  ==========  ============================================================
Bits        Field       Content
==========  ==========  ============================================================
[307:180]   src_addr    source address; IPv4 in [307:276] with [275:180] zero
[179:52]    dst_addr    destination address; IPv4 in [179:148] with [147:52] zero
[51:36]     src_l4      TCP or UDP source port; ICMP type in [43:36]
[35:20]     dst_l4      TCP or UDP destination port; ICMP code in [27:20]
[19:12]     protocol    IPv4 protocol, or the IPv6 upper-layer next header
[11:10]     family      0 neither, 1 IPv4, 2 IPv6 (3 never occurs in a key)
[9:0]       in_port     ingress source port from tuser
==========  ==========  ============================================================

Addresses and ports are taken in network byte order, so the first byte of an
address on the wire is its most significant byte. An IPv4 prefix of length n
is an address prefix of length n. ICMP type and code are used for protocol 1
in IPv4 and next header 58 in IPv6. Every other protocol leaves both L4 fields
zero. The family field keeps the two families apart, so an IPv6 header with
the IPv4-mapped address ::ffff:10.1.2.3 never matches an IPv4 rule that
names the family.

Tuple descriptor
----------------

A descriptor gives one prefix length for each key field. A prefix of length n
keeps the top n bits of the field.

==========  ==============  =======
Bits        Field           Range
==========  ==============  =======
[35:28]     src_addr_len    0..128
[27:20]     dst_addr_len    0..128
[19:15]     src_l4_len      0..16
[14:10]     dst_l4_len      0..16
[9:6]       protocol_len    0..8
[5:4]       family_len      0..2
[3:0]       in_port_len     0..10
==========  ==============  =======

A descriptor with any length outside its range is illegal. The expanded mask
of a descriptor is the 308-bit AND mask of the key. Port ranges are expanded
into prefixes by the control software.

Rules and matching
------------------

A rule is a descriptor, a value, a 16-bit priority and a 14-bit rule index.
Its value is stored masked by its descriptor. A key matches a rule when
``(key & mask) == value``. A table rule takes its table's descriptor, and an
overflow rule carries its own.

Among the matching rules of the header's generation the winner has the
highest priority. A tie goes to the lower rule index, then to the lower table
number, and an overflow rule loses a full tie to a table rule. Two overflow
rules that tie fully are resolved by the lower entry number, which is not
seen at the ports.

Generations
-----------

The block holds two generations of the rule set. A global generation bit G
starts at 0 after reset, with both generations empty. Every header is tagged
with G when it is accepted, looks up the rule set of that generation, and
reports the tag in its result.

Inserts and deletes change only the shadow generation, !G, so traffic does not
see them. A commit flips G between two header acceptances. Every header
accepted before the flip gets the old generation in full and every header
accepted after it gets the new one. After the flip the engine waits until no
header with the old tag can still read the tables and then copies the new
active generation into the shadow, so the shadow again starts equal to the
active set. The commit completes after that copy.

For the reference model this gives two rule lists: the committed list, which
headers tagged with G see, and the pending list, which is the committed list
with every insert and delete since the last commit applied. A commit makes
the pending list the committed list. A result whose generation bit differs
from the current G belongs to the previous committed list. No header ever
sees a mix of the two.

Commands
--------

Software writes a command into the staging registers and pushes it into the
8-entry command FIFO. The update engine runs one command at a time in FIFO
order and pushes one status word for each command into the 16-entry status
FIFO. A command completes only when its status can be pushed, so a full
status FIFO holds the engine.

======  ================  ======================================  ========================
Opcode  Command           Operands                                Statuses
======  ================  ======================================  ========================
1       table insert      table, key, priority, rule index        OK, SPILLED, DUPLICATE,
                                                                  FULL, INVALID
2       table delete      table, key                              OK, ABSENT, INVALID
3       overflow insert   descriptor, key, priority, rule index   OK, DUPLICATE, FULL,
                                                                  INVALID
4       overflow delete   descriptor, key                         OK, ABSENT, INVALID
5       set tuple         table, descriptor                       OK, INVALID
6       commit            none                                    OK
other   none              none                                    INVALID
======  ================  ======================================  ========================

A table number at or above NUM_TABLES in a table insert, table delete or set
tuple, an illegal descriptor in an overflow command or a set tuple, and an
unknown opcode give INVALID and change nothing. Other commands ignore the
fields they do not use. The key is masked by the descriptor
(the table's or the command's) before it is used, so key bits outside the
prefixes are ignored.

- Table insert. DUPLICATE when the pending list already holds a rule with the
  same masked value in that table, or an overflow rule whose descriptor
  equals the table's and whose value equals the masked key. A rule that only
  covers the key with another descriptor is no duplicate. Otherwise the rule
  is placed in one of its two buckets, moving resident rules of that table
  along a cuckoo path of at most KICK_BOUND moves when both buckets are full
  (status OK with the final location). The path is found by a random walk,
  which can miss a path that exists. When no path is found the table is
  left unchanged and the rule is placed in a free overflow entry with the
  table's descriptor (SPILLED, location in the overflow), or the insert fails
  with FULL.
- Table delete. Removes the pending rule with the same masked value from that
  table. When the table has none, it removes the pending overflow rule whose
  descriptor equals the table's and whose value equals the masked key. When
  neither exists the status is ABSENT. An overflow rule that merely covers
  the key is never removed.
- Overflow insert. DUPLICATE when a pending overflow rule has the same
  descriptor and value, FULL when no overflow entry is free, else OK with the
  entry number.
- Overflow delete. Removes the pending overflow rule with the same descriptor
  and value, else ABSENT.
- Set tuple. Sets a table's descriptor. It is INVALID unless the table holds
  no rule in either generation, counting the rules spilled from it into the
  overflow array. The descriptor applies to both generations at once.
- Commit. Flips G and completes after the shadow copy.

A slot holding a committed rule becomes free only after the commit that
follows the rule's delete. A rule inserted and deleted again before any commit
frees its slot at once. Moves along a cuckoo path never change which rules
either generation holds.

Status word
~~~~~~~~~~~

========  ==========  ================================================================
Bits      Field       Meaning
========  ==========  ================================================================
[3:0]     code        0 OK, 1 SPILLED, 2 DUPLICATE, 3 ABSENT, 4 FULL, 5 INVALID
[4]       overflow    the location is an overflow entry
[5]       way         table way, zero when [4] is set
[7:6]     slot        slot in the bucket, zero when [4] is set
[15:8]    row         table row, or the overflow entry number when [4] is set
[19:16]   table       the command's table for table insert, table delete and
                      set tuple, else zero
[27:20]   tag         software tag from the command
[30:28]   reserved    zero
[31]      valid       set when the read popped a status
========  ==========  ================================================================

The location (bits [15:4]) is the slot written by an insert, or the slot or
entry cleared by a delete. It is zero for every other status and command.

Exception classes
-----------------

The key extractor parses Ethernet with up to two VLAN tags (TPID 0x8100 or
0x88A8), IPv4 with options, IPv6 with up to three extension headers (next
header 0 hop-by-hop, 43 routing, 44 fragment, 60 destination options, 51
authentication header) in any order, and a type may repeat, then TCP (6), UDP (17), ICMP (1, IPv4) or ICMPv6 (58,
IPv6). A header that fails a check gets an exception class and the action
that software has programmed for that class. The class never changes the
latency.

Offsets below are byte offsets in the frame. L3 is the offset after the tags
(14, 18 or 22). LEN is the frame length from tuser. A byte is needed when the
key or the walk reads it. The datagram end is L3 plus the IPv4 total length,
or L3 + 40 plus the IPv6 payload length.

The checks run in this order and the first failure wins:

1. Ethernet. Truncated when LEN < L3. Then not IP when the EtherType after
   the tags is neither 0x0800 nor 0x86DD (a third tag is not IP).
2. IP header. Truncated when LEN < L3 + 1. Bad version when the version
   nibble disagrees with the EtherType. For IPv4, bad IHL when IHL < 5.
   Truncated when the length field is not inside the frame (LEN < L3 + 4 for
   IPv4, LEN < L3 + 6 for IPv6). Length mismatch when the datagram end lies
   past LEN, or when the IPv4 total length is below 4 x IHL. These checks
   together put the whole IPv4 header, or the fixed IPv6 header, inside the
   frame and the datagram.
3. IPv4 fragment. Non-first fragment when the fragment offset is non-zero.
4. IPv6 extension walk, for each extension header in turn. A fourth
   extension header is chain past window, whatever its position, and none of
   its bytes are checked. The next-header and length bytes
   of each extension header are needed, and for a fragment header also its
   offset bytes. Truncated when any needed byte of the step lies at or past
   the datagram end or LEN, else chain past window when any lies at or past
   byte 128. Then a
   fragment header with a non-zero offset is non-first fragment and ends the
   walk. The extension header length is (len + 1) x 8 bytes, 8 for a fragment
   header and (len + 2) x 4 for an authentication header.
5. Upper layer. TCP and UDP need their four port bytes, ICMP and ICMPv6 their
   type and code bytes. Truncated when any needed byte of the step lies at or
   past the datagram end or LEN, else chain past window when any lies at or
   past byte 128. Other protocols need no bytes.

The key of a header with an exception holds exactly the fields below, and
every other field is zero. ``in_port`` is always kept. The family is set
whenever the Ethernet checks have passed and the EtherType is IPv4 or IPv6.

====  ==================  ===================  =========  ==========  ========  =========
Code  Class               Raised at            family     addresses   protocol  L4 fields
====  ==================  ===================  =========  ==========  ========  =========
1     truncated           Ethernet             neither    zero        zero      zero
1     truncated           IP header            kept       zero        zero      zero
1     truncated           extension walk       kept       kept        zero      zero
1     truncated           upper layer          kept       kept        kept      zero
2     bad version         IP header            kept       zero        zero      zero
3     bad IHL             IP header            kept       zero        zero      zero
4     length mismatch     IP header            kept       zero        zero      zero
5     chain past window   extension walk       kept       kept        zero      zero
5     chain past window   upper layer          kept       kept        kept      zero
6     non-first fragment  IPv4 or IPv6         kept       kept        kept      zero
7     not IP              Ethernet             neither    zero        zero      zero
====  ==================  ===================  =========  ==========  ========  =========

For an IPv6 non-first fragment the protocol is the fragment header's next
header. The action decides the result. Classify looks up the key above like
any other, and permit, drop and trap return the class and action with the
match fields zero.

Registers
---------

Addresses are byte addresses of 32-bit registers, and the two low address
bits are ignored. Reads of unmapped addresses and of CMD_PUSH return zero,
and writes to unmapped addresses or to read-only registers are ignored, both
with an OKAY response. Write strobes are honoured byte by byte on the
read-write registers and on IRQ_PENDING, so a write with no strobe set
changes none of them. A write to CMD_PUSH pushes whatever its strobes,
even with none set. Bits that a register's row does not name read
zero. The only SLVERR response is the one for a push to a full command FIFO.

The slave serves one read and one write at a time. It takes the write
address and the write data in either order, in one cycle or in different
cycles. ``s_axil_rvalid`` rises three cycles after the read address
handshake, and ``s_axil_bvalid`` rises two cycles after the later of the
write address and write data handshakes.
A read takes one cycle more than a register select alone would need, because
the counter words are read in two halves on consecutive cycles.

A write is performed in the cycle after the later of its two handshakes. A
read whose address handshake comes after that handshake returns the written
value, and a read whose handshake comes in the same cycle or earlier returns
the value before the write. The same order holds for the side effects of a
write, such as a pending bit cleared or a command pushed.

======  ===============  ======  ===========  ===================================================
Offset  Name             Access  Reset        Content
======  ===============  ======  ===========  ===================================================
0x000   ID               RO      0x43484E10   [31:8] "CHN" in ASCII, [7:4] major and [3:0] minor
                                              version (1.0)
0x004   PARAMS           RO      build        [7:0] NUM_TABLES, [15:8] log2 ROWS_PER_WAY,
                                              [23:16] OVERFLOW_ENTRIES, [31:24] pipeline depth
0x008   STATE            RO      0            [0] initialization done, set one cycle
                                              before [7:4] leaves 0, [1] generation G,
                                              [2] engine busy, [7:4] engine state,
                                              [11:8] command FIFO level, [20:16] status FIFO
                                              level
0x00C   KICK_BOUND       RW      128          [7:0] cuckoo move bound; a value above 128
                                              in [7:0] stores 128, [31:8] are ignored
0x010   EXC_ACTION       RW      0x0EA8       action of class c in [2c+1:2c], c = 1 to 7;
                                              [1:0] read zero
0x014   IRQ_PENDING      RW1C    0            [0] status available (read only),
                                              [1] FULL status pushed, [2] INVALID status pushed
0x018   IRQ_ENABLE       RW      0            [2:0] enables of the pending bits
0x01C   STATUS_POP       RO      0            a read pops the status FIFO (status word above)
0x020   CMD_KEY0..9      RW      0            key bits [32i+31:32i] at 0x020 + 4i;
                                              CMD_KEY9 holds [307:288] in [19:0]
0x048   CMD_DESC_LO      RW      0            descriptor [31:0]
0x04C   CMD_DESC_HI      RW      0            [3:0] descriptor [35:32]
0x050   CMD_RULE         RW      0            [15:0] priority, [29:16] rule index
0x054   CMD_CTRL         RW      0            [3:0] opcode, [11:8] table, [23:16] tag
0x058   CMD_PUSH         WO      --           a write pushes the staged command
0x100   TABLE_DESC       RO      0            table t descriptor [31:0] at 0x100 + 8t,
                                              [35:32] at 0x104 + 8t; zero past NUM_TABLES
0x200   COUNT_HI         RO      0            [15:0] bits [47:32] latched by the last read
                                              of a counter word
0x204   PKT_COUNT        RO      0            packet counter [31:0]
0x208   MISS_COUNT       RO      0            miss counter [31:0]
0x220   EXC_COUNT        RO      0            class c counter [31:0] at 0x220 + 4c, c = 0 to 7
0x240   MATCH_COUNT      RO      0            table t match counter [31:0] at 0x240 + 4t,
                                              overflow match counter at 0x280;
                                              zero past NUM_TABLES
0x2C0   SPILL_COUNT      RO      0            table t spill counter [31:0] at 0x2C0 + 4t;
                                              zero past NUM_TABLES
0x300   OCCUPANCY        RO      0            [11:0] occupied slots of table t at 0x300 + 4t,
                                              occupied overflow entries at 0x340;
                                              zero past NUM_TABLES
======  ===============  ======  ===========  ===================================================

The reset value of EXC_ACTION sets truncated, bad version, bad IHL and length
mismatch to drop, chain past window to trap, and non-first fragment and not
IP to classify. The engine states in STATE[7:4] are 0 initialization, 1 idle,
2 decode and probe, 3 kick search, 4 move, 5 write, 6 drain, 7 sync and 8
status push, which lasts while the status FIFO is full. The engine is busy in
every state but 0 and 1.

Status available is the level "status FIFO not empty". It clears only when
the last status has been read, and a write of one to it does nothing. The
FULL and INVALID bits are set when a status with that code is pushed and
cleared by writing one. ``irq`` is the OR of the pending bits that are
enabled.

The C header ``chn_acl_regs.h`` names every address, field and reset value
above with the prefix ``CHN_ACL_``.

Counters
~~~~~~~~

Every counter is 48 bits wide. It counts events at the result port or at the
status FIFO, resets to zero with the block and wraps from 2^48 - 1 to zero.
Software cannot write or clear a counter, so it takes differences between
reads.

==============  ============  =====================================================
Counter         Word          Adds one for every
==============  ============  =====================================================
PKT_COUNT       0x204         result taken at the result port
                              (``m_res_tvalid`` and ``m_res_tready`` high)
MISS_COUNT      0x208         result taken with action classify and hit zero
EXC_COUNT c     0x220 + 4c    result taken with class c (class 0 counts the
                              well-formed headers)
MATCH_COUNT s   0x240 + 4s    result taken with hit set and source s (table s,
                              or 16 for the overflow array)
SPILL_COUNT t   0x2C0 + 4t    SPILLED status with table t, counted when it is
                              pushed into the status FIFO
==============  ============  =====================================================

Results are counted when the sink takes them, so a result held by a stalled
sink is counted late, and a header dropped by a reset is never counted. The
eight EXC_COUNT sum to PKT_COUNT. PKT_COUNT equals MISS_COUNT plus the sum of
the MATCH_COUNT plus the results whose action is not classify.

A read of a counter word returns bits [31:0] of the counter and copies bits
[47:32] of the same value into COUNT_HI. Software reads the counter word
first and COUNT_HI next. COUNT_HI is shared by all counters, so a read of
another counter word in between replaces it, and software that reads counters
from more than one thread must keep each pair of reads together. Reads of
COUNT_HI, OCCUPANCY and every register outside the counter block leave
COUNT_HI unchanged. The counter block runs from 0x200 to 0x2FC. A word of
it that holds no counter (0x20C to 0x21C, 0x284 to 0x2BC, and the counters
of tables past NUM_TABLES) reads as a counter that stays zero, so its read
sets COUNT_HI to zero.

A counter read returns the number of events before the cycle of its read
address handshake. A result taken in cycle a - 1 or earlier is included when
the handshake is in cycle a, and a result taken in cycle a or later is not.
A status pushed into the status FIFO counts in the same way from the cycle
of the push. A SPILLED status that software has popped is therefore included
in every later read of SPILL_COUNT of its table.

Occupancy
~~~~~~~~~

OCCUPANCY t is the number of slots of table t that hold a rule in either
generation, 0 to 8 x ROWS_PER_WAY. The word at 0x340 is the number of
overflow entries that hold a rule in either generation, 0 to
OVERFLOW_ENTRIES, and it includes the rules spilled from the tables. A slot
whose committed rule has been deleted stays occupied until the commit that
follows the delete. A rule inserted and deleted again before any commit
leaves its slot free at once.

These words are levels, not counters, and a read of one does not touch
COUNT_HI. They follow the rule writes by a few cycles. Once the status of a
command has been popped, every later OCCUPANCY read includes the changes of
that command. A read while the command runs may or may not include them, and
during a commit it may include some of the freed slots. A cuckoo move never
changes the count, although the moved rule holds both its old and its new
slot for a few cycles. An insert along a path adds one when the new rule is
written.

When requests meet
------------------

- A push to CMD_PUSH when the command FIFO is full is answered SLVERR and
  changes nothing. The FIFO, its level and the staging registers keep their
  values and no status is pushed for it. Software reads the command FIFO
  level before it pushes. The FIFO counts as full in the cycle in which the
  push is performed even when the engine takes a command from it in that
  cycle, so that push is refused too.
- A push copies the staging registers as they are in the cycle of the write.
  The staging registers keep their values and can be reused. Because writes
  are served one at a time, a push holds every staging write answered before
  it and none that comes after it.
- STATUS_POP samples and pops the status FIFO in the cycle after the read
  address handshake. A read of an empty FIFO returns zero and changes
  nothing. A read in the cycle in which the engine pushes a status sees the
  FIFO as it was before the push, so when the FIFO was empty the read
  returns zero and the new status stays for the next read.
- A pending bit set by a status push in the cycle in which a write of one to
  it is performed stays set.
- A counter event in the cycle of a counter read's address handshake is left
  out of that read and included in the next. COUNT_HI always holds the high
  bits of the value whose low bits the counter read returned, also when the
  counter wraps its low 32 bits before COUNT_HI is read.
- A table insert uses the KICK_BOUND value it finds when the engine takes it
  from the command FIFO. An insert taken after the write response uses the
  new bound, also when it was queued before the write, an insert already
  running keeps the old bound, and one taken during the write may use
  either.
- An EXC_ACTION write gives the old action to every header accepted more than
  28 cycles before the first handshake of the write and the new action to
  every header accepted in or after the cycle in which ``s_axil_bvalid``
  rises. A header accepted in between may get either value, but never a mix
  of the two.
- A commit and headers in flight: each header sees the generation it was
  tagged with, in full. The flip comes after the push of the commit is
  performed and before its status is pushed, so headers accepted up to the
  push handshake are tagged with the old G and headers accepted after the
  status has been read with the new one. STATE[1] shows the G with which a
  header accepted in the cycle after the read address handshake is tagged.
- A set tuple changes TABLE_DESC before its status is pushed, so a read
  after the status has been popped returns the new descriptor. A read while
  the command runs may return either.
- A command pushed while the tables initialize after reset waits in the FIFO
  and starts when the initialization ends.

Same-row read and write
~~~~~~~~~~~~~~~~~~~~~~~

A header or an engine probe reads both ways of its row in every table at one
clock edge. The update engine writes at most one table entry at an edge, or
during the generation copy one row of generation bits in every table and way.
Each table registers the engine's write before its RAMs, so every write is
made one clock edge later than the engine presents it, in the order the
engine issued it. The edges named below are those at which writes are made.
A read of a row that the engine writes at the same edge returns the new row,
that is the row with the write applied. The RAM leaves the written bits
undefined in that case, so the block keeps a registered copy of the write and
merges it into the read data of each way whose row was written. A read
therefore sees every write made at its own edge or before it and none made
later, and never a mix of two row states.

Two invariants hold under this rule.

- Generation. Every result is the best match of exactly the old or exactly
  the new generation. Inserts and deletes change only the shadow generation,
  a move keeps the rules of both generations (below), and the generation copy
  after a commit starts only when no header tagged with the old generation
  can still read the tables. The header's own generation thus holds the same
  rules in the row before a write as in the new row. Forwarding rules out the
  third case, a read of a half-written row.
- Moves. A resident rule is never missed during a cuckoo move. The move
  writes the copy of the rule, with its generation bits, at an earlier edge
  than the one that clears the rule's old slot. A read before the clearing
  edge finds the rule in its old slot. A read at that edge or later finds the
  copy, because it sees the clearing write and every write before it. A read
  at the edge of the copy finds both, which are identical and give the same
  result.

Reset
-----

The block has one clock domain and one reset. Reset clears every control
register to its reset value, clears the counters and COUNT_HI, empties both
FIFOs and the result queue, drops the headers in flight without results,
sets G to 0 and empties both generations. After reset release the tables
are initialized, ROWS_PER_WAY cycles with every RAM row written to zero. No port accepts a transfer while
the logic behind it is in reset: ``s_hdr_tready``, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low in reset, ``s_hdr_tready``
stays low until the initialization has ended, and ``m_res_tvalid``,
``s_axil_bvalid`` and ``s_axil_rvalid`` are low in reset. The release of
``rst_n`` passes a two-flop synchronizer and then the AXI4-Lite port enable
register, so the AXI4-Lite ready outputs can stay low for three cycles after
the release. A low pulse of ``rst_n`` of any length resets the block, also
one with no clock edge inside it. The AXI4-Lite slave accepts accesses from then on, also
during the table initialization. An access that is open when reset is
asserted is dropped without a response and leaves no trace after the reset.

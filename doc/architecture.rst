Architecture
============

The classifier is one fixed-latency pipeline that never stalls. Every header
accepted at the input runs through the same stages and leaves as one result,
so results come out in header order without reorder logic. Rule updates use
the same pipeline: the update engine reads the tables by injecting probes
into cycles that carry no header, so lookups and updates share one set of
hash units, RAM read ports and comparators. Flow control sits at the two
ends. Admission takes a header only when the result queue has a slot reserved
for it, so a stall of the result sink only drains the pipeline.

The block runs in one clock domain at 600 MHz (1,667 ps) on ASAP7. The
asynchronous reset is released through the synchronizer wrapper
``chn_reset_sync``.

Units
-----

==========================  ==================================================
Unit                        Job
==========================  ==================================================
``chn_admission``           Header handshake, credit count, generation tag,
                            the one-cycle update bubble in 256
``chn_key_extract``         Ethernet, VLAN, IPv4 and IPv6 with the extension
                            walk, L4 fields, exception class, 308-bit key
``chn_mask_hash``           Probe injection, per-table key mask, two H3
                            hashes per table, row addresses
``chn_tuple_table``         Two ways of ``chn_ram_1r1w``, masked key
                            register, row match and write-forward merge, key
                            compare and hit select per table
``chn_write_forward``       One registered copy of the engine's write command
                            for all tables
``chn_overflow``            s17 key register, ternary compare of every entry
                            and the best-hit tree
``chn_resolver``            Best hit over the tables and the overflow
``chn_result``              Exception action, result queue, credit return
``chn_update_engine``       Commands, probes, kick-path search and moves,
                            commit, drain and sync
``chn_csr``                 AXI4-Lite registers, command and status FIFOs,
                            counters, interrupt
==========================  ==================================================

Pipeline
--------

Stage N is the cycle N after the header handshake. Each unit meets its
latency exactly, and the package ``chn_acl_pkg`` derives every figure below
from the unit latencies.

=========  ==================  ====================================================
Stages     Unit                Work
=========  ==================  ====================================================
s0 - s1    admission           beat, tuser and generation tag registered
s1 - s16   key extractor       L2 and tags, L3 base and checks, three extension
                               steps, L4 fields, class, key
s16 - s19  mask and hash       probe mux, AND mask, H3 XOR trees in two levels,
                               row index registered
s19 - s21  tuple tables        key mask and forward compare, macro read, forward
                               merge, compare and select
s17 - s21  overflow            ternary compare, then the 64-to-1 tree
s21 - s26  resolver            best hit over 17 sources
s26 - s28  result              exception action, queue write and bypass read
=========  ==================  ====================================================

The pipeline depth is 28 cycles and the credit limit 29, the depth plus the
one-cycle credit return. A probe accepted in s16 gives the engine its
response in s21. After a commit, the engine waits 21 cycles until no header
with the old tag can still read a generation bit.

Tables and RAM
--------------

A table has two ways of ROWS_PER_WAY rows. A row is a bucket of four 340-bit
entries (masked key, priority, rule index and two generation bits), so one
way is a 1R1W array of ROWS_PER_WAY x 1,360 bits with a per-bit write mask.
``chn_ram_1r1w`` maps arrays above 4,096 bits onto fakeregfile_128x64 macros
(22 columns, and banks of 128 rows), and smaller arrays onto flops. At the
default size the tables use 704 macros.

The hash unit's row register drives the macro read address directly. The
macro returns the row in the next cycle, about 218 ps after the clock, and
the key compare, the generation check and the one-hot select of the hit
finish in that cycle. The hash unit's key register of s19 is shared by all
tables and crosses the block, so it gets a 600 ps input budget in the unit
layout and must not reach the compare. Each table masks the key with its own
mask and registers it on a lookup or probe read, so the compare starts at the
macro output and at a register of the table. The mask is quasi-static. It
changes only while its table is empty, so a key that was hashed under one
mask and registered under the other cannot hit. No table keeps a full-row
register.

The overflow array compares all entries in s17 and reduces the 64 hits by
two compare-and-select levels in each of s18, s19 and s20. The hash unit
sends the output of its s16 probe mux (meta, key and descriptor) to the
array unregistered, and the array registers its own s17 copy with the same
enables and reset. The hash unit's s17 key therefore drives only the H3
trees, and the array's copy only the 64 entry compares (19,712 compare
inputs). The copy adds 311 flops (the key with the valid, probe and
generation bits), and the descriptor register moved from the hash unit to
the array.

The engine owns every write port. It writes one entry, or one set of
generation bits in a sync, in a cycle, over one bus that every table shares.
The bus crosses the block, so each table registers the write command and
its data. One slot's write mask covers about 340 mask pins in each way, so
the table decodes the slot enables from the bus and registers a copy of them
for every macro column, which drives only that macro's mask pins (66
enable flops a table at the default size, kept apart in synthesis). Every
write therefore reaches the RAM one cycle after the bus shows it, in the
engine's order.
A lookup that reads a row in the cycle a write lands in it must see the new
row, and the macro does not promise that. ``chn_write_forward`` registers the
bus once in step with the tables and keeps one registered copy of every
landing write for the whole block. Each table matches its reads of s19
against its own registered write, which in s19 holds exactly the write that
the merge of s20 forwards, and registers the row-match flag of a way once for
every macro column, so each copy drives only the merge of that column's bits.
The merge replaces the written bits of the read data in s20 and feeds only
the selected entry and the probe response. Its masks are decoded from the
table's own copy of the write fields, and only the entry data and the sync
bits come from the forward unit's copy, which crosses the block.

The compare and the hit take nothing from the merge or from the forward
unit. Whatever they need of the forwarded write is found in s19 from the
table's own write register and registered, and a slot whose key or whose bit
of the header's generation the write replaces takes that result instead of
the RAM's. The registers of a table for the key and the forwarding are listed
below, with their flops at the default size.

===========================  =====  ==========================================
Register                     Flops  Content
===========================  =====  ==========================================
``key_s20``                  308    lookup key under the table's mask
``forward_key_equal_s20``    1      forwarded key equals the masked key
``key_replaced_s20``         8      the write replaces the slot's key
``valid_replaced_s20``       8      the write replaces the slot's bit of the
                                    header's generation
``forward_valid_s20``        8      that bit as the write leaves it
``forward_*_s20``            6      sync, slot, entry and generation enables
                                    of the write, for the merge masks
``forward_q``                44     row-match flag, one per way and column
===========================  =====  ==========================================

Update engine
-------------

The engine executes one command at a time. Inserts and deletes change only
the shadow generation and become visible at a commit.

- Insert. A key probe reads both buckets of the target table and the
  overflow match vector. A free slot takes the entry. With both buckets full
  the engine searches a kick path without writing (random walk, at most
  KICK_BOUND moves, never the same slot twice), then executes it backwards,
  re-reading each source before it writes its copy, and clears no source
  before the copy is written. A failed search leaves the tables unchanged
  and spills the rule to the overflow.
- Delete. The shadow bit of the matching entry is cleared. The overflow is
  searched only by equal descriptor and equal value.
- Commit. The generation flips between two admission cycles. After the drain
  the engine syncs the overflow and then every row marked in the dirty
  bitmap, so that the shadow equals the new active generation. The search of
  the bitmap takes two registered stages, a per-group summary and then the
  lowest row within the lowest dirty group.

The engine takes a probe slot in any cycle without a header. With a probe
waiting and no free slot, admission gives one bubble at the next 256-cycle
boundary, so the sustained rate is at least 255/256 headers per cycle.

Area
----

At the default size the tables hold 5.57 Mbit in 704 macros, and the
overflow array holds its 64 entries in flops. The cell, flop and area
figures per unit come from ``make synth`` and are given in the README.

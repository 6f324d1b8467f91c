..
   ----------------------------------------------------------------------------
   interface.rst : ports, registers and behaviour of hf_bisr
   ----------------------------------------------------------------------------

=========================================
Heathfield-BISR interface specification
=========================================

----------
1 Overview
----------

Heathfield-BISR (top module ``hf_bisr``) is an in-field reliability
controller for 256 KiB of on-chip SRAM. The memory is served to one AXI4
master, and the controls and counters sit behind an APB4 slave. Every 64-bit
word is stored as a Hsiao SEC-DED (72,64) codeword in one of eight banks. A
bank holds 4,096 home rows and 64 spare rows, and every access passes through
a four-stage pipeline that corrects single-bit errors and flags the rest.

Around the array the block tests words while traffic flows, diagnoses the
faults it finds and moves failing words into spare rows online. The repair
scheme follows "Reliability of ECC-Based Memory Architectures with Online
Self-Repair Capabilities", sections "Proposed Online Repair Scheme" and
"Remap CAM Strategy", with SEC-DED in place of SEC and with online testing.

1.1 Release contents
====================

The table below lists which features the RTL of this release contains. A
feature marked not built is specified here only where it changes what the
ports show, and nothing in this release may be taken to depend on it.

+------------------------------------+------------+----------------------------------------------+
| Feature                            | State      | Remarks                                      |
+====================================+============+==============================================+
| AXI4 slave, INCR and WRAP bursts,  | built      |                                              |
| 8 reads and 8 writes outstanding   |            |                                              |
+------------------------------------+------------+----------------------------------------------+
| Eight bank pipelines with SEC-DED  | built      |                                              |
| correction, known-pair correction  |            |                                              |
| and detect-only mode               |            |                                              |
+------------------------------------+------------+----------------------------------------------+
| Partial writes as                  | built      | With the in-flight write table.              |
| read-modify-write                  |            |                                              |
+------------------------------------+------------+----------------------------------------------+
| Initialization sweep,              | built      |                                              |
| ``init_hold_i`` and                |            |                                              |
| ``INIT_CTRL.GO``                   |            |                                              |
+------------------------------------+------------+----------------------------------------------+
| Boot March (``boot_march_en_i``)   | built      | Section 8.4.                                 |
+------------------------------------+------------+----------------------------------------------+
| Transparent March and diagnostic   | built      | Section 8.3.                                 |
| elements                           |            |                                              |
+------------------------------------+------------+----------------------------------------------+
| Remap CAM, spare test, migration,  | built      | Section 8.1.                                 |
| cancellation and re-home           |            |                                              |
+------------------------------------+------------+----------------------------------------------+
| Diagnosis and repair policy        | built      | Section 8.2.                                 |
+------------------------------------+------------+----------------------------------------------+
| Remap table save and restore       | built      | Read-out, change counter and ``REMAP_ALLOC`` |
|                                    |            | (section 8.5).                               |
+------------------------------------+------------+----------------------------------------------+
| Registers of section 9.1           | built      |                                              |
+------------------------------------+------------+----------------------------------------------+
| Patrol and demand scrub            | built      | Section 8.6.                                 |
+------------------------------------+------------+----------------------------------------------+
| Error log and interrupt            | built      | Sections 9.5 and 9.6.                        |
+------------------------------------+------------+----------------------------------------------+

-------
2 Ports
-------

The table below lists the ports of ``hf_bisr``. All inputs are sampled and all
outputs are driven on the rising edge of ``clk_i``.

=====================  =====  =====  =====================================================
Port                   Dir    Width  Description
=====================  =====  =====  =====================================================
``clk_i``              in     1      clock of the whole block
``rst_ni``             in     1      reset, active low, asserted asynchronously
``boot_march_en_i``    in     1      strap, runs the boot March before the sweep
``init_hold_i``        in     1      strap, holds the initialization sweep until
                                     ``INIT_CTRL.GO`` is written
``axi_awid_i``         in     4      write address ID
``axi_awaddr_i``       in     18     write byte address
``axi_awlen_i``        in     8      write burst length minus one
``axi_awsize_i``       in     3      write beat size, log2 of bytes
``axi_awburst_i``      in     2      write burst type
``axi_awlock_i``       in     1      write lock type, treated as normal
``axi_awvalid_i``      in     1      write address valid
``axi_awready_o``      out    1      write address ready
``axi_wdata_i``        in     64     write data
``axi_wstrb_i``        in     8      write byte strobes
``axi_wlast_i``        in     1      last write beat, ignored
``axi_wvalid_i``       in     1      write data valid
``axi_wready_o``       out    1      write data ready
``axi_bid_o``          out    4      write response ID
``axi_bresp_o``        out    2      write response
``axi_bvalid_o``       out    1      write response valid
``axi_bready_i``       in     1      write response ready
``axi_arid_i``         in     4      read address ID
``axi_araddr_i``       in     18     read byte address
``axi_arlen_i``        in     8      read burst length minus one
``axi_arsize_i``       in     3      read beat size, log2 of bytes
``axi_arburst_i``      in     2      read burst type
``axi_arlock_i``       in     1      read lock type, treated as normal
``axi_arvalid_i``      in     1      read address valid
``axi_arready_o``      out    1      read address ready
``axi_rid_o``          out    4      read data ID
``axi_rdata_o``        out    64     read data
``axi_rresp_o``        out    2      read response
``axi_rlast_o``        out    1      last read beat
``axi_rvalid_o``       out    1      read data valid
``axi_rready_i``       in     1      read data ready
``apb_psel_i``         in     1      APB select
``apb_penable_i``      in     1      APB enable, marks the access phase
``apb_pwrite_i``       in     1      APB write
``apb_paddr_i``        in     12     APB byte address
``apb_pwdata_i``       in     32     APB write data
``apb_pstrb_i``        in     4      APB write byte strobes
``apb_prdata_o``       out    32     APB read data
``apb_pready_o``       out    1      APB ready
``apb_pslverr_o``      out    1      APB error response
``irq_o``              out    1      interrupt, active high, level (section 9.6)
=====================  =====  =====  =====================================================

The AXI port has no cache, protection, QoS, region or user signals, and the
APB port has no PPROT. The block behaves the same whatever a master drives on
them.

The two straps are sampled on the first rising edge of ``clk_i`` at which
``rst_ni`` is high. They must be stable while ``rst_ni`` is low and at that
edge. Later changes are ignored until the next reset.

-------------------
3 Clock and reset
-------------------

3.1 Clock
=========

The block has one clock, ``clk_i``, and both bus ports run on it. The target
is 425 MHz (2,353 ps) in ASAP7. There is no other clock or reset domain, so a
reset always resets the AXI port, the APB port and the memory controller
together.

3.2 Reset
=========

``rst_ni`` is asserted asynchronously and must be released synchronously to
``clk_i``. While it is low, ``axi_awready_o``, ``axi_wready_o``,
``axi_arready_o``, ``axi_bvalid_o``, ``axi_rvalid_o``, ``apb_pready_o``,
``apb_pslverr_o`` and ``irq_o`` are low. No port accepts a transfer while the
block is in reset. The data and ID outputs are undefined until their valid is
asserted.

A reset abandons every transaction, element and repair in flight. Accepted
transactions get no response, and queued W beats are discarded. The reset
returns every register to its reset value and clears the in-flight write
table, the word lock, the fault tables, the remap CAMs and the diagnosis CAM,
so every repair is forgotten. The array itself is not reset, but the
initialization sweep writes every logical word before the AXI port opens, so
after any reset every word reads as zero. A master that is not reset with the
block must treat its outstanding transactions as lost. Software carries
repairs across a reset with the save and restore of section 8.5.

3.3 First cycle after reset
===========================

Cycle 1 is the cycle that begins with the first rising edge of ``clk_i`` at
which ``rst_ni`` is high. The APB port serves a transfer whose setup phase is
in cycle 1, and completes it in its access phase in cycle 2 with
``apb_pready_o`` high. The AXI ready outputs stay low until the
initialization sweep has finished. A master may assert a valid in cycle 1,
and that transfer waits.

3.4 Initialization sweep
========================

The initialization sweep writes the zero codeword (all 72 bits zero) to
logical rows 0 to 4,095 of all eight banks in parallel. It addresses logical
rows through the remap lookup, so a restored mapping receives the zeros in
its spare row and the home row is left alone. The table below gives when the
sweep starts.

=================================  ==================================================
Straps at reset release            Sweep start
=================================  ==================================================
both low                           at reset release
``boot_march_en_i`` high           when the boot March of section 8.4 has finished
``init_hold_i`` high               after the access phase of the first APB write
                                   that sets ``INIT_CTRL.GO``, and not before the
                                   boot March has finished
=================================  ==================================================

The sweep finishes within 4,200 cycles of its start when every spare test
passes and no repair runs during it. A repair runs until diagnosis has taken
its outcome and the spare tests that follow it have ended, so allocations
written to ``REMAP_ALLOC`` before ``GO``, and the repairs of rows that the
boot March found failing, can still run when the sweep starts. Each repair
that runs during the sweep can add up to 24 cycles when it finds a free entry
in its bank. One that needs a cancellation can add up to 20 cycles for each
single-fault entry of its bank and 32 more, because each victim that it
skips under section 8.1 adds up to 20 cycles before one is cancelled. Each
spare test that fails during the sweep can add up to 31 cycles.
When the sweep has finished, ``STATUS.INIT_DONE`` reads 1, and from then on
the AXI port accepts transfers and the transparent March may start. No AXI
handshake completes while ``STATUS.INIT_DONE`` reads 0. The APB port is fully
served before and during the sweep.

While the sweep is held after the boot March, if any, has finished, the
block writes a home row only for the remap, in the spare tests of the two
victims' home rows once at most one entry of a bank is free and in the
copy-back of a cancellation (section 8.1). Spare rows may be tested and
written, by the spare tests of the remap and by the migrations of a
restore. Software restores a saved remap table in this window and then
writes ``GO``. Until ``INIT_DONE`` a word holds zero or nothing, so a
migration or copy-back whose locked read is made before ``INIT_DONE``
writes the zero codeword, whatever the read found, and an uncorrectable
read stops neither of them. No word therefore starts out with the contents
of a bad home row or of a restored spare. From ``INIT_DONE`` on, a
migration never copies an uncorrectable word, and a victim whose spare
reads uncorrectable is skipped (section 8.1).

-------------
4 Address map
-------------

The AXI address is an 18-bit byte address, and all of its 256 KiB is memory.
The table below gives its fields. Consecutive 64-bit words fall in
consecutive banks, so every burst walks across the banks.

=========  ========================================
Bits       Field
=========  ========================================
[2:0]      byte within the 64-bit word
[5:3]      bank, 0 to 7
[17:6]     row within the bank, 0 to 4,095
=========  ========================================

Each bank has 4,160 physical rows. Rows 0 to 4,095 are home rows, and row
4,096 + i is the spare row of remap entry i. A logical row is served from its
home row unless a valid remap entry maps it to a spare. No AXI address
reaches a spare row directly. The registers of section 9 are addressed on the
APB port with a 12-bit byte address.

----------------
5 AXI4 interface
----------------

5.1 Handshakes and bursts
=========================

Every channel follows the AXI4 valid and ready rules. W beats may arrive
before their AW, and up to 8 such beats are accepted and held. WLAST is not
checked, because the burst length comes from ``axi_awlen_i``. The table below
gives the bursts the port accepts.

==========  =====================  ======  ==========================================
Burst       AxLEN                  AxSIZE  Addressing
==========  =====================  ======  ==========================================
INCR        0 to 255               0 to 3  AXI4 rules, wrapping at the top of the
                                           256 KiB space. A burst that crosses a
                                           4 KiB boundary is served normally.
WRAP        1, 3, 7 or 15          0 to 3  AXI4 rules. An unaligned start address is
                                           aligned down to AxSIZE.
==========  =====================  ======  ==========================================

Any other combination is unsupported and answered as in section 5.5.

A narrow read beat returns the whole 64-bit word, and byte lanes outside the
addressed bytes carry the memory contents. Consecutive narrow write beats
of one burst that fall in the same word are merged into one word access with
the strobes OR-ed. A write access with all eight strobes set is a full
write. Any other strobe pattern, all zero included, makes the access a
read-modify-write. A read-modify-write with all strobes low still reads and
checks the word and writes it back unchanged.

A set AxLOCK is treated as a normal access and answered OKAY, never EXOKAY.

5.2 Outstanding transactions and ordering
=========================================

The table below gives the port's limits. When a limit is reached the
corresponding ready output stays low.

======================================================  =====
Limit                                                   Value
======================================================  =====
AR transactions accepted and not fully returned         8
AW transactions accepted and not yet answered on B      8
W beats held ahead of their AW                          8
R beats buffered between the banks and the R channel    8
======================================================  =====

Reads complete in AR acceptance order across all IDs, and the beats of
different reads are never interleaved. B responses are returned in AW
acceptance order across all IDs. Per-ID ordering follows from both rules.


5.3 Latency and throughput
==========================

A read is uncontended when the AR queue and the read issue register are
empty, the R channel has no beat waiting and ``axi_rready_i`` is high, and
each beat finds its bank free. A bank is free for a read beat when no host
write beat, read-modify-write write-back or maintenance access wins it in
that cycle, and the row is neither locked nor held by an in-flight partial
write. For an uncontended read whose AR handshake is in cycle 0,
``axi_rvalid_o`` of beat k is high in cycle 5 + k. This holds exactly,
whether the word was clean or corrected, in either ECC mode, and whether the
word is served from its home row or from a spare. Contention only adds
cycles, and the order of section 5.2 is kept.

The write response is sent after every beat of the burst has been accepted
by its bank and the read of every partial beat has been checked. Its latency
is not fixed.

The port can hand one read beat and one write beat to the banks per cycle.
Uniform random full-word traffic must sustain at least 0.9 beats per cycle,
counting R and W beats together, with the transparent March and the patrol
scrub at their reset settings.

5.4 Responses
=============

The table below gives the response for each case. SLVERR is ``2'b10``, and
DECERR is never returned.

+--------------------------------+------------+----------------------------------------+
| Case                           | Memory     | Response                               |
+================================+============+========================================+
| Read beat, clean word          | unchanged  | OKAY with the data                     |
+--------------------------------+------------+----------------------------------------+
| Read beat, corrected word      | unchanged  | OKAY with the corrected data           |
| (single bit or known pair)     |            |                                        |
+--------------------------------+------------+----------------------------------------+
| Read beat, any nonzero         | unchanged  | SLVERR with RDATA zero                 |
| syndrome, detect-only mode     |            |                                        |
+--------------------------------+------------+----------------------------------------+
| Read beat, uncorrectable word  | unchanged  | SLVERR with RDATA zero                 |
+--------------------------------+------------+----------------------------------------+
| Full write beat                | written    | no error                               |
+--------------------------------+------------+----------------------------------------+
| Partial write beat, clean or   | merged and | no error                               |
| corrected word                 | written    |                                        |
+--------------------------------+------------+----------------------------------------+
| Partial write beat,            | unchanged  | BRESP SLVERR. The other beats of the   |
| uncorrectable word, or any     |            | burst are still written.               |
| nonzero syndrome in            |            |                                        |
| detect-only mode               |            |                                        |
+--------------------------------+------------+----------------------------------------+

One write burst gets one B response, which is SLVERR when any of its beats
failed and OKAY otherwise.

5.5 Unsupported bursts
======================

A FIXED burst, the reserved burst type ``2'b11``, a WRAP burst whose length is
not 2, 4, 8 or 16, and an AxSIZE above 3 make no memory access. The table
below gives the answer.

=========  ==================================================================
Channel    Answer
=========  ==================================================================
Read       AxLEN + 1 beats, each SLVERR with RDATA zero, RLAST on the last.
           They take their place in the AR order.
Write      All AxLEN + 1 W beats are consumed, then one B response SLVERR in
           AW order.
=========  ==================================================================

Unsupported bursts count toward the outstanding limits and do not change the
counters of section 9.

------
6 ECC
------

6.1 Codeword
============

A codeword has 72 bits. Bits 0 to 63 are data bits 0 to 63, and bits 64 to
71 are check bits 0 to 7. The all-zero codeword is valid and holds data zero.

6.2 H matrix
============

Each codeword bit i has an 8-bit column ``H[i]``, and every column has odd
weight. The columns are built by this rule:

* data bits 0 to 55 take the 56 values of weight 3, in increasing order,
* data bits 56 to 63 take ``8'h1F`` rotated left by 0 to 7 within 8 bits,
* check bit j (codeword bit 64 + j) takes ``1 << j``.

Every row of the matrix then has exactly 27 ones. The table below lists all 72
columns in hexadecimal, eight codeword bits to a line.

========  ====  ====  ====  ====  ====  ====  ====  ====
Bits      +0    +1    +2    +3    +4    +5    +6    +7
========  ====  ====  ====  ====  ====  ====  ====  ====
0 to 7    07    0B    0D    0E    13    15    16    19
8 to 15   1A    1C    23    25    26    29    2A    2C
16 to 23  31    32    34    38    43    45    46    49
24 to 31  4A    4C    51    52    54    58    61    62
32 to 39  64    68    70    83    85    86    89    8A
40 to 47  8C    91    92    94    98    A1    A2    A4
48 to 55  A8    B0    C1    C2    C4    C8    D0    E0
56 to 63  1F    3E    7C    F8    F1    E3    C7    8F
64 to 71  01    02    04    08    10    20    40    80
========  ====  ====  ====  ====  ====  ====  ====  ====

6.3 Encoding and syndrome
=========================

Check bit j is the XOR of the data bits whose column has bit j set. Syndrome
bit j is the XOR of all 72 codeword bits whose column has bit j set, so a
codeword as written has syndrome zero. The table below gives reference
encodings.

========================  ===========
Data                      Check bits
========================  ===========
``64'h0000000000000000``  ``8'h00``
``64'h0000000000000001``  ``8'h07``
``64'h8000000000000000``  ``8'h8F``
``64'h0123456789ABCDEF``  ``8'h42``
``64'h5555555555555555``  ``8'h00``
``64'hFFFFFFFFFFFFFFFF``  ``8'h00``
========================  ===========

6.4 Decoding
============

The decoder classifies every read by its syndrome. Each bank also keeps a
fault table of 4 entries, each a physical row with two known hard-fault bit
positions p and q. The table below gives the outcomes in order of
precedence.

+------------------------------+---------------+----------------------------------+
| Syndrome                     | Status        | Result                           |
+==============================+===============+==================================+
| zero                         | clean         | data as read                     |
+------------------------------+---------------+----------------------------------+
| ``H[i]``                     | corrected     | bit i flipped, i from 0 to 71    |
+------------------------------+---------------+----------------------------------+
| ``H[p] ^ H[q]`` with (p, q)  | known pair    | bits p and q flipped             |
| listed for the physical row  |               |                                  |
+------------------------------+---------------+----------------------------------+
| any other value              | uncorrectable | raw codeword, flagged            |
+------------------------------+---------------+----------------------------------+


A single-bit syndrome has odd weight and a pair syndrome even weight, so the
two corrected cases never overlap. An entry always has p different from q,
and a zero syndrome is clean whatever the fault table holds. Every
double-bit error outside a known pair is detected. Entries are written by
the transparent March and by diagnosis (section 8.2), and an entry is
cleared when its row leaves service. While a bank's table holds 4 other
rows, a newly found two-fault word of that bank is flagged, not corrected,
until it is repaired.

6.5 Detect-only mode
====================

With ``ECC_CTRL.DETECT_ONLY`` set, a host read beat or the read of a partial
write treats every nonzero syndrome as an error. The read beat answers SLVERR
with RDATA zero, and a partial write leaves the word unchanged and answers
SLVERR. Full writes are not affected. The sweep, the March elements and the
repair sequences keep correcting in this mode.

-----------------------------------------
7 Requests that meet on one word or unit
-----------------------------------------

The port behaves as if every beat took effect on its word at one instant
between its address handshake (and, for a write, its W handshake) and its
response. Maintenance (March elements, spare tests and repairs) never changes
the value a word holds for the host. The table below gives the outcome
wherever requests can meet.

+----------------------------------+--------------------------------------------------------+
| Case                             | Outcome                                                |
+==================================+========================================================+
| Read and write to one word, both | Either order. Each read beat returns the whole old     |
| outstanding                      | word or the whole new word, never a mix of the two.    |
+----------------------------------+--------------------------------------------------------+
| Read whose AR handshake follows  | The read sees that write. A read whose AR handshake is |
| the B handshake of a write       | in the same cycle may see either value.                |
+----------------------------------+--------------------------------------------------------+
| Two writes to one word, full or  | They take effect in AW acceptance order. A partial     |
| partial                          | write merges into the word as the earlier write left   |
|                                  | it.                                                    |
+----------------------------------+--------------------------------------------------------+
| Partial write to an              | The beat answers SLVERR and changes nothing. Reads     |
| uncorrectable word               | keep answering SLVERR until a full write replaces the  |
|                                  | word, or until diagnosis lists the two hard bits that  |
|                                  | explain the error (section 8.2), after which reads     |
|                                  | return the last written data with OKAY.                |
+----------------------------------+--------------------------------------------------------+
| Partial writes in one bank       | At most 4 are in flight per bank. A further partial    |
|                                  | beat to that bank waits.                               |
+----------------------------------+--------------------------------------------------------+
| Read beat and write beat to one  | The bank takes them in turn, alternating when both     |
| bank in one cycle                | keep wanting it. Either order if they are to one word. |
+----------------------------------+--------------------------------------------------------+
| AXI request during the boot      | It waits. No handshake completes before                |
| March or the initialization      | ``STATUS.INIT_DONE`` reads 1.                          |
| sweep                            |                                                        |
+----------------------------------+--------------------------------------------------------+
| Host beat on a word locked by a  | The beat waits, and it passes within 12 cycles of the  |
| March element or a repair        | first cycle the lock refused it, counting the cycle in |
| sequence                         | which the lock was taken if the beat was offered then. |
|                                  | Cycles it waited before that for other accesses to its |
|                                  | bank are contention (section 5.3). This holds for a    |
|                                  | read and a write that wait together too.               |
|                                  | It passes before any new lock on that word is taken.   |
|                                  | When a read and a write both wait on the word, the     |
|                                  | read passes first.                                     |
+----------------------------------+--------------------------------------------------------+
| Sequence that needs the lock of  | A transparent pass element waits while host beats to   |
| a word and host beats to that    | the word are offered, for at most 16 cycles. It then   |
| word                             | takes the lock although a beat is offered, and that    |
|                                  | beat waits as in the row above. A diagnostic element   |
|                                  | and every repair sequence (migration, cancellation,    |
|                                  | re-home) take the lock without waiting for host beats, |
|                                  | because they lie on the 256-cycle repair path.         |
+----------------------------------+--------------------------------------------------------+
| Diagnostic pair and transparent  | The pair goes first, unless the pass element has       |
| pass element of one bank         | already locked its word and then finishes first. A     |
|                                  | pass element that had not locked its word runs after   |
|                                  | the pair.                                              |
+----------------------------------+--------------------------------------------------------+
| Host write and March element on  | The write lands after the element's restore, so the    |
| the locked word                  | word holds the written data afterwards. A read that    |
|                                  | waited returns the word as restored, never a test      |
|                                  | pattern.                                               |
+----------------------------------+--------------------------------------------------------+
| Host beat and migration,         | No write is lost. A partial write already in flight    |
| cancellation or re-home of its   | completes before the sequence locks the word. Later    |
| word                             | beats wait on the lock and then use the word in its    |
|                                  | new row.                                               |
+----------------------------------+--------------------------------------------------------+
| Uncorrectable host read of a     | The beat answers SLVERR. Diagnosis runs both March     |
| word with no fault-table entry   | elements on the word before any repair, and the repair |
|                                  | follows from the hard bits they prove (section 8.2).   |
+----------------------------------+--------------------------------------------------------+
| Repair of a word that reads      | A migration never copies an uncorrectable word. The    |
| uncorrectable                    | word stays in place, flagged, and is repaired once a   |
|                                  | read or a host write shows it readable.                |
+----------------------------------+--------------------------------------------------------+
| March report and read event for  | They are merged into one diagnosis entry. Each bank    |
| one word                         | runs at most one repair at a time.                     |
+----------------------------------+--------------------------------------------------------+
| ``REMAP_ALLOC`` write while      | The write answers with ``apb_pslverr_o`` high and is   |
| ``BUSY`` reads 1                 | ignored.                                               |
+----------------------------------+--------------------------------------------------------+
| Allocation for a row that        | Ignored. The entry and the word are unchanged.         |
| already has a valid entry        |                                                        |
+----------------------------------+--------------------------------------------------------+
| Table save overlapped by a       | ``REMAP_CHANGES`` differs between the reads before and |
| repair                           | after the save, and software repeats it.               |
+----------------------------------+--------------------------------------------------------+
| Mode change by APB write         | Transactions whose address handshake follows the       |
|                                  | access phase of the APB write use the new ECC mode on  |
|                                  | every beat. Beats of transactions accepted earlier may |
|                                  | use either mode, each beat one or the other. A policy  |
|                                  | change applies from the next repair decision, and      |
|                                  | repairs already made stay. A new March interval        |
|                                  | applies from the next element start. A new scrub       |
|                                  | interval applies from the next patrol slot. Clearing   |
|                                  | ``PATROL_EN`` lets the slot in flight finish and       |
|                                  | starts no further patrol slot, and clearing            |
|                                  | ``DEMAND_EN`` queues no further word while the words   |
|                                  | already queued are still served.                       |
+----------------------------------+--------------------------------------------------------+
| Counter event in the cycle of a  | The event is either counted after the clear or lost.   |
| clearing write                   | Events of later cycles are always counted.             |
+----------------------------------+--------------------------------------------------------+
| Scrub write-back and host write  | The host write wins. The write-back is dropped when a  |
| to one word                      | host write to the word, full or partial, entered the   |
|                                  | bank's pipeline after the scrub read. A partial write  |
|                                  | in flight when the slot starts completes before the    |
|                                  | scrub read.                                            |
+----------------------------------+--------------------------------------------------------+
| Scrub slot and a locked word     | The scrub read waits until the lock is released, so a  |
|                                  | slot never reads a test pattern.                       |
+----------------------------------+--------------------------------------------------------+
| Corrected host read of a word    | The word is not queued a second time. A corrected read |
| already in the demand queue, or  | that finds the queue full with other words is dropped  |
| a full queue                     | and counted in ``DEMAND_DROP_COUNT``.                  |
+----------------------------------+--------------------------------------------------------+
| Host reads with an error of one  | Events of one row merge in the bank's event queue, and |
| bank, several rows in            | an uncorrectable row that finds two others queued goes |
| consecutive cycles               | to the demand queue. Its scrub slot reports the host   |
|                                  | read, whatever the slot's own read finds, so a host    |
|                                  | write in between hides no fault.                       |
|                                  | Every uncorrectable row is diagnosed unless four       |
|                                  | uncorrectable words fill the demand queue (section     |
|                                  | 8.2).                                                  |
+----------------------------------+--------------------------------------------------------+
| Uncorrectable read of a word     | With the syndrome that flagged the word and within the |
| whose pair proved no bit         | hold-off, no pair runs, whatever has happened to the   |
|                                  | word since. With another syndrome a pair runs at once. |
|                                  | A read whose event absorbed a readable read of the     |
|                                  | word in its bank queue also clears the flag and asks   |
|                                  | for a pair (section 8.2).                              |
+----------------------------------+--------------------------------------------------------+
| Error log full                   | A new record is dropped, counted in                    |
|                                  | ``ERRLOG_DROP_COUNT``, and sets ``LOG_OVERFLOW``. The  |
|                                  | records held are kept.                                 |
+----------------------------------+--------------------------------------------------------+
| Error log full, a read of        | The read returns the oldest record and removes it, and |
| ``ERRLOG_DATA1`` and a new       | the new record takes the freed place, so it is not     |
| record in one cycle              | dropped and ``LEVEL`` stays 32. Of two new records the |
|                                  | first takes the place and the second is dropped.       |
+----------------------------------+--------------------------------------------------------+
| ``IRQ_STATUS`` write of one and  | The bit reads 1 afterwards. An event is never lost to  |
| an event of that bit in one      | the clearing write.                                    |
| cycle                            |                                                        |
+----------------------------------+--------------------------------------------------------+

------------------------
8 Reliability functions
------------------------

8.1 Remap and repair
====================

Each bank has a 64-entry remap CAM. Entry i owns spare row 4,096 + i and is
free, valid or retired. A valid entry holds a logical row, a class
(multi-fault or single-fault) and a cancellable flag, and the bank serves
that logical row from the spare. A new single-fault entry is cancellable
unless its home row has already been found with two or more failing bits,
and a multi-fault entry never is. The two ends of the CAM are filled as in
the remap CAM strategy cited in section 1. RC2F is the next entry for a multi-fault word and
counts up from 0, and RC1F the next entry for a single-fault word and counts
down from 63. The rules below hold at every clock edge and are visible
through the read-out of section 9.

* Each logical row has at most one valid entry, and a spare never maps to
  another spare.
* Valid multi-fault entries lie below RC2F, valid single-fault entries above
  RC1F, and the CAM is full when RC2F exceeds RC1F.
* A spare is tested before it first serves a word. The test writes and reads
  back all zeros, all ones, the ``0x55`` pattern and its complement on the
  raw 72 bits. A spare that fails its test, or a boot March, is retired and
  never used again.
* The free entry at each pointer is tested ahead of need. Every other free
  spare is tested again once per transparent pass, at most one such test per
  1,024 cycles in each bank.
* Once at most one entry is free and the boot March, if any, has finished,
  the home rows of the two lowest cancellable single-fault entries (the
  victims) are given the spare test ahead of need, again whenever either
  victim changes and once per transparent pass. A victim whose home row
  shows two or more failing bits is made not cancellable, and while no entry
  is free it joins the multi-fault region before any repair needs it.

The table below gives the three repair sequences as seen from outside.

+------------------+------------------------------------------------------------------------+
| Sequence         | Effect                                                                 |
+==================+========================================================================+
| Migration        | The word is locked, read through the fault table and written into a    |
|                  | tested spare. The entry becomes valid at the end of the cycle in which |
|                  | the spare write is made, and from the next cycle on the word is served |
|                  | from the spare. The fault-table entry of the old row is cleared. A     |
|                  | word that reads uncorrectable from ``INIT_DONE`` on is not copied, and |
|                  | the entry is not taken (section 3.4).                                  |
+------------------+------------------------------------------------------------------------+
| Cancellation     | Used when a multi-fault word needs an entry and the CAM is full. The   |
|                  | victim is the cancellable single-fault entry with the lowest index,    |
|                  | whose home row has passed the spare test ahead of need. The victim's   |
|                  | word is locked, its home row is written and read with zeros and with   |
|                  | ones, and the word is copied back to its home row. The entry is freed  |
|                  | at the end of the cycle of that write, with RC2F and RC1F set to it,   |
|                  | and any single-fault entry below it, none of them cancellable, joins   |
|                  | the multi-fault region. The freed spare is then tested and the word    |
|                  | migrated into it, back to back. The victim is skipped when its spare   |
|                  | reads uncorrectable from ``INIT_DONE`` on (section 3.4) or its home    |
|                  | row shows two or more failing bits (nothing is written home then), or  |
|                  | when its entry was made not cancellable. A skipped victim joins the    |
|                  | multi-fault region, with RC1F set to its index and RC2F to its index   |
|                  | plus one. A freed spare that fails its test is retired. Either way the |
|                  | second victim is cancelled next. While the boot March runs, a repair   |
|                  | that needs a cancellation waits until the boot March has finished.     |
+------------------+------------------------------------------------------------------------+
| Re-home          | Used when hard bits are proven in the spare of a mapped word. The word |
|                  | migrates to another tested spare of the class it now has, and the new  |
|                  | entry becomes valid and the old one retired in one cycle.              |
+------------------+------------------------------------------------------------------------+

A word found with two hard faults is served from a spare within 256 cycles,
under any host traffic, and no write to it is lost. The time runs from the
array read that found the second fault (the last read of the failing March
element, or the read of the host beat) to the spare write of the migration.
Until then, and for as long as it stays unrepaired, the word is read through
the fault table and returns its data with OKAY.

Within a bank, diagnostic pairs and repairs are served in the order in which
diagnosis takes the findings that ask for them (section 8.2), and the
error-log records of the findings leave in that order. A pair never starts
ahead of the multi-fault repair of a word found earlier, and a repair
never starts ahead of the pair of a word found earlier. The one exception is a later
finding of a word whose pair or repair is already waiting or under way,
which keeps that word's place. A word whose repair is held until it reads
correctable (because its locked read was uncorrectable, or its pair proved
bits while it read uncorrectable) does not keep its place. When it reads
correctable again, its repair ranks as a new finding taken at that event.
A finding is ahead of a word when diagnosis
took it before the word's own finding event, or when it is such a later
finding of a word found earlier. The 256 cycles above are the target for
every such word. The block meets them for a word found by a read whose
finding event diagnosis takes while no diagnostic pair or repair of its bank
is pending or ahead of it. A word found by a transparent pass element has
no bound within 256 cycles, because its report can wait in the March's
report queue behind the reports of other banks. A word with p pairs and r repairs of its bank ahead of it, and
still pending at its finding read, is served within 256 + 67 p + 164 r
cycles. Whenever p + r is greater than zero this bound misses the target,
because the pairs and repairs of one bank are served one after another. For
example, when a host read finds a word of a bank uncorrectable and a scrub
read finds another word of the bank one cycle later, and diagnosis takes the
scrub's finding first, the scrub's word is served first. The host's word is
served within 487 cycles (256 + 67 + 164), which misses the target by up to
231 cycles. Two cases are outside these figures, a flagged word read again
with the flag's syndrome and a row handed to the demand scrub, and section
8.2 gives both.

A multi-fault word that finds the CAM full with no victim left is not
repaired. It stays in its home row, read through the fault table. Such a
word is unrepaired, which means exactly that no spare of its bank can take
it. It adds one to ``UNREPAIRED_COUNT``, writes an ``UNREPAIRED`` record to
the error log and sets ``IRQ_STATUS.UNREPAIRED``, once for as long as
diagnosis holds its entry (section 8.2). A single-fault word that finds no
free entry is left to ECC and is not counted.

8.2 Diagnosis and policy
========================

Diagnosis keeps a 32-entry CAM keyed by bank and row, holding the distinct
hard bits proven on the row. A word with two or more hard bits is
multi-fault, and a word with one is single-fault. Hard bits are proven by
March elements (transparent, diagnostic or boot). A corrected host read is
counted, but it does not make a word faulty on its own. The table below gives
how each finding is handled.

+--------------------------------+----------------------------------------------------------+
| Finding                        | Handling                                                 |
+================================+==========================================================+
| Element with two or more       | The element lists the first two failing bits in the      |
| failing bits on a home row     | fault table before it releases the word, and a           |
|                                | multi-fault repair is dispatched at once.                |
+--------------------------------+----------------------------------------------------------+
| Two elements of one word with  | The reports are merged, diagnosis lists the pair in the  |
| one different failing bit each | fault table, and a multi-fault repair follows.           |
+--------------------------------+----------------------------------------------------------+
| Element with one failing bit   | Single-fault repair under SPARE_WHILE_LAST while the CAM |
|                                | has a free entry, otherwise left to ECC.                 |
+--------------------------------+----------------------------------------------------------+
| Uncorrectable host read or     | A diagnostic pair (both elements, back to back, ahead of |
| partial-write read of an       | the transparent pass, reported once for both) runs on    |
| unmapped word                  | the word first. With two or more proven bits, which the  |
|                                | pair lists in the fault table before it releases the     |
|                                | word, the word is repaired as multi-fault                |
|                                | and migrates with corrected data. With one it is handled |
|                                | as a single-fault word once it reads readable or is      |
|                                | rewritten. With none it is not repaired and stays        |
|                                | flagged until rewritten.                                 |
+--------------------------------+----------------------------------------------------------+
| Uncorrectable read of a mapped | A diagnostic pair runs on its spare. The word is         |
| word                           | re-homed only when the pair proves one or more hard bits |
|                                | in the spare. Otherwise nothing moves.                   |
+--------------------------------+----------------------------------------------------------+
| Uncorrectable scrub read or    | Handled as an uncorrectable host read of the word, on    |
| verify read                    | its home row or, for a mapped word, on its spare.        |
+--------------------------------+----------------------------------------------------------+
| Scrub verify read corrected    | A diagnostic pair runs on the row that was read, unless  |
| again (recurring error)        | a pair or a repair of the word is already under way.     |
|                                | With two or more proven bits the word is repaired as     |
|                                | multi-fault. With one it is a single-fault word, which   |
|                                | is repaired under SPARE_WHILE_LAST because it reads      |
|                                | correctable. With none nothing is done. A repair of the  |
|                                | word held until it reads correctable goes ahead. A       |
|                                | single-fault repair that waits for dispatch counts as    |
|                                | under way, also under UE_ONLY, which never dispatches    |
|                                | it, so such a word gets no further pair.                 |
+--------------------------------+----------------------------------------------------------+
| Scrub write-back with a clean  | Logged only.                                             |
| verify read                    |                                                          |
+--------------------------------+----------------------------------------------------------+
| Failing home row in the boot   | Multi-fault rows are repaired at once, single-fault rows |
| March                          | when the boot March has finished.                        |
+--------------------------------+----------------------------------------------------------+
| Software allocation            | Dispatched whatever the policy, with the class written   |
|                                | to ``REMAP_ALLOC``.                                      |
+--------------------------------+----------------------------------------------------------+

Under the policy UE_ONLY only multi-fault words and software allocations
are repaired. Under SPARE_WHILE_LAST single-fault words are also repaired
while the remap CAM has a free entry. Under either policy a multi-fault word
may cancel a single-fault entry. A mapped word whose home row is later
proven multi-fault loses its cancellable flag. Each bank runs one repair at
a time, and multi-fault words go before single-fault ones.

Each bank runs one diagnostic pair at a time, and pairs of different banks
run at the same time. Within a bank, pairs are requested in the order in
which words asked for them, so a word that asks for a pair waits for at most
31 pairs of other words of its bank. Not counted are pairs chosen in a cycle
in which a March report of the word itself was being merged into its entry,
because the word is passed over for that one choice. The age of an entry,
which also orders the replacement below, runs from its allocation, from its
latest request for a pair, from the finding that made an entry with no
action pending wait for a repair, or from the event that let a repair held
until its word reads correctable go again, whichever came last. Repairs of one bank
are dispatched multi-fault words first and then by age, and banks dispatch
independently. A repair is not dispatched while an older word of its bank
waits for its pair or runs it. A later finding that needs no pair, such as
the report of a transparent element that the pair waited behind or a
software allocation, therefore never goes ahead of an earlier word still in
diagnosis. Likewise a pair is not started while its bank runs a repair
(from its dispatch until diagnosis takes its completion), nor while an
older word of its bank runs a pair or waits for a multi-fault repair. The pair of a word found while an earlier word's repair waits or
runs therefore starts only after that repair has written its spare, and
the order of section 8.1 holds. A single-fault word waiting for its repair
holds no pair, because multi-fault repairs go before it. A repair is not
dispatched while a pair of its bank runs, because a single-fault entry that
turns multi-fault keeps its age and can be older than that pair.

A word whose pair proved no hard bit is flagged with the syndrome of the
uncorrectable read that asked for the pair. Its later uncorrectable reads
(host, partial-write or scrub) with that syndrome ask for no further pair,
because the word reads uncorrectable until it is rewritten and a partial
write that answers SLVERR does not rewrite it. An uncorrectable read with
another syndrome asks for a pair at once, as an unflagged word does, and the
bound of section 8.1 holds for it. The flag is cleared when the word is seen
readable (a corrected host or partial-write read, a verified scrub write-back
or a recurring scrub error), when an element proves a bit in it, and when its
hold-off ends. The hold-off ends between 65,537 and 131,072 cycles after the
cycle in which diagnosis took the pair's last report, set by a free-running
counter whose epochs are 65,536 cycles long. A read with the flag's syndrome
whose event diagnosis takes earlier asks for no pair, and one taken later
asks for a pair.

A host read event that absorbed a corrected or known-pair read of its row in
the bank queue (the merges of the table below, in either order) counts as
seen readable. When diagnosis takes it, the flag is cleared first, so the
event asks for a pair whatever its syndrome.

A further case outside the 256-cycle bound of section 8.1 is any uncorrectable
read with the flag's syndrome whose event diagnosis takes within the
hold-off, and which has not been seen readable as above. This holds whatever
has happened to the word since the flag was set. A word rewritten by full
writes that reads with the flag's syndrome again is such a read, and so is a
word never rewritten whose two flipped cells have since become hard faults,
because both keep the syndrome. Such a word is diagnosed by its first
uncorrectable read after the hold-off, or by its next transparent pass
element.

When a finding needs a diagnosis entry and all 32 are taken, the oldest entry
that needs no further action and does not hold an unrepaired word is
replaced, then the oldest single-fault entry still waiting for its repair
(software allocations excepted). While diagnosis holds 16 or more unrepaired
words, not counting one whose entry changes in that cycle, the oldest of them
is replaced next. A finding that still has no room is deferred. It adds one
to ``DEFERRED_COUNT``, writes a ``DEFERRED`` record to the error log and sets
``IRQ_STATUS.DEFERRED``, but it is not counted as unrepaired, because a spare
may still take the word once it is found again (by the next March pass,
scrub slot or read). Findings are element reports with a failing bit, boot
reports, uncorrectable reads and recurring scrub errors.

The entry of an unrepaired word is kept, and later findings of the word merge
into it without counting it again, a software allocation of the word
included. A word is counted twice in ``UNREPAIRED_COUNT`` only when its entry
was replaced under the rule above, the word is found again, and its repair is
again reported unrepaired.

Host read events reach diagnosis through a 2-entry queue per bank. An event
carries the logical and physical row, the decode status and the syndrome of
its read, and the syndrome is the one that the event's error-log record
shows (section 9.5). The table below gives what happens to an event, with
the queue as it stands after diagnosis has taken its head in that cycle,
except for the last row, which counts an event that diagnosis takes in the
same cycle as still queued.

+------------------------------------+------------------------------------------------+
| Event and queue                    | Outcome                                        |
+====================================+================================================+
| a queued event of the same row and | the new event replaces it, and diagnosis sees  |
| the same class                     | the newer syndrome                             |
+------------------------------------+------------------------------------------------+
| uncorrectable, a corrected event   | the uncorrectable event replaces it, goes      |
| of the row queued                  | ahead of corrected events and is marked seen   |
|                                    | readable                                       |
+------------------------------------+------------------------------------------------+
| corrected, an uncorrectable event  | merged into it, no record of its own, and the  |
| of the row queued                  | queued event is marked seen readable           |
+------------------------------------+------------------------------------------------+
| uncorrectable, new row             | queued ahead of corrected events. A corrected  |
|                                    | event that no longer fits is lost              |
+------------------------------------+------------------------------------------------+
| corrected, new row, queue full     | lost                                           |
+------------------------------------+------------------------------------------------+
| uncorrectable, new row, two        | handed to the demand queue of section 8.6 as   |
| uncorrectable events of other rows | an uncorrectable word with the physical row    |
| queued                             | and syndrome of its read. Its scrub slot       |
|                                    | reports that read to diagnosis whatever the    |
|                                    | slot's own read finds, with the read's         |
|                                    | ``HOST_UE`` record, and diagnosis handles it   |
|                                    | as any uncorrectable host read                 |
+------------------------------------+------------------------------------------------+

A handed-over row is lost only when the demand queue holds four uncorrectable
words. Each lost event, corrected or handed over, adds one to
``EVENT_DROP_COUNT``, and a merged event adds nothing. A lost uncorrectable
word is found again by its next uncorrectable read, by a scrub slot or by
its next transparent pass element.

A handed-over row reaches diagnosis later than a queued one, and its bound
is the base bound of section 8.1 with two changes. The two rows queued
ahead of it in its bank count as two pairs and two repairs ahead, priced as
for any word queued in one bank. The scrub delay takes the place of the
event queue and the intake wait, from the array read to the report of its
slot taken by diagnosis. The table below gives the terms of the scrub delay,
where R is the wait of a scrub read at its bank, from the cycle the scrub
offers it to the cycle it passes the bank's first stage (at least 1), and W
the intake wait bound of 42 cycles.

+-----------------------------------------------------+-------------------+
| Term                                                | Cycles            |
+=====================================================+===================+
| array read to the word queued in the demand queue   | 4                 |
+-----------------------------------------------------+-------------------+
| slots that start before its own: the one running,   | 8 (R + W + 12)    |
| three uncorrectable words ahead and one patrol slot |                   |
| before each demand slot, each at most R + W + 12    |                   |
+-----------------------------------------------------+-------------------+
| its own slot: start, read, report and intake wait   | R + W + 5         |
+-----------------------------------------------------+-------------------+
| total                                               | 9 R + 9 W + 105   |
+-----------------------------------------------------+-------------------+

A slot turn is the start, the read's wait R, at most 10 cycles to the report
or to the end of a slot without one, and the intake wait, and the next slot
starts in the cycle after diagnosis takes the report. Corrected demand words
queue behind the uncorrectable ones and delay it only by the slot already
running. This specification gives no figure for R yet, so the bound of a
handed-over row has no figure in cycles.

Diagnosis takes one event a cycle from its sources: the eight bank event
queues, the March (pass reports and boot reads), the merged reports of
diagnostic pairs, the scrub, the eight remap completions and
``REMAP_ALLOC``. Diagnosis chooses the source it takes one cycle ahead and
takes it in the next cycle. A pair report is taken in the cycle it is
offered, ahead of every other source. Next, a source that has waited 7
cycles to be chosen goes ahead of the rest, so it is taken ahead of them
once it has waited 8 cycles. Otherwise uncorrectable events (host,
partial-write and scrub reads) go first. Among the other sources of one
level, each is taken in turn. Every source with an event waiting is taken
after it has waited at most 42 cycles, whatever the other sources offer, and
the intake drops no event. For an uncorrectable event at the head of its
bank queue the 42 cycles count from the first cycle in which it is at the
head. The March and ``REMAP_ALLOC`` are held back while diagnosis lacks room
for them. The 42 cycles hold for them in every wait in which they are never
held back, and a wait in which one of them is held back for room in any
cycle has no bound. A source that is held back in a cycle is not chosen in
it, and so it is not taken in the cycle after. ``REMAP_ALLOC`` is held back
in a cycle unless, in the cycle before, at least 5 entries were
free, idle without an unrepaired word, or waiting single-fault repairs that
are not software allocations, or diagnosis held 16 or more unrepaired words.
It is therefore taken in a cycle only when the cycle two before it was such
a cycle. The March is held back under the same rule, except when in the
cycle before a multi-fault repair was waiting until its word reads
correctable, because it waits for a report that may be queued behind the
held one. A March report taken that way can find no room and is then
deferred. A March report or a ``REMAP_ALLOC`` request that is taken can also
find no entry when, before its entry is written, a waiting single-fault
repair is dispatched or the entry of an unrepaired word is replaced, and it
is then deferred as a finding is. Pair reports are never held back.

8.3 Transparent March
=====================

While ``MARCH_CTRL.ENABLE`` is set and ``STATUS.INIT_DONE`` reads 1, one
element starts every ``MARCH_CTRL.INTERVAL`` cycles. Word w, from 0 to
32,767, is row w div 8 of bank w mod 8, which is address order, and each
word gets element 0 and then element 1. A pass is 65,536 elements. It ends
by adding one to ``MARCH_STATUS.PASS_COUNT``, and the next pass starts from
word 0.

A diagnostic pair runs element 0 and then element 1 on one word, back to
back, in the March engine of the word's bank. It goes ahead of the pass: a
pass element of that bank that has not yet locked its word waits until the
pair is done, and one that has locked its word finishes first. Pairs of
different banks run at the same time, and pairs also run while ``ENABLE``
is clear.

An element locks the word with its first read R1 on the row that serves it
and takes the raw R1 codeword as its base B. E is the set of even and O the
set of odd codeword bits. The table below gives the slots of an element,
counted from R1.

+----------+--------------------------------+--------------------------------+
| Slot     | Element 0                      | Element 1                      |
+==========+================================+================================+
| 0        | read R1, lock                  | read R1, lock                  |
+----------+--------------------------------+--------------------------------+
| 2        | write B xor O                  | write B xor E                  |
+----------+--------------------------------+--------------------------------+
| 4        | write B xor all ones           | write B xor all ones           |
+----------+--------------------------------+--------------------------------+
| 6        | write B xor E                  | write B xor O                  |
+----------+--------------------------------+--------------------------------+
| 8        | write the restore value        | write the restore value        |
+----------+--------------------------------+--------------------------------+
| 3, 5, 7, | read, compared with the value  | the same                       |
| 9        | written before it              |                                |
+----------+--------------------------------+--------------------------------+
| 11       | fault table written when two   | the same                       |
|          | or more bits failed, lock      |                                |
|          | released                       |                                |
+----------+--------------------------------+--------------------------------+

The restore value is the corrected codeword when R1 was corrected (single
bit or known pair) and B otherwise, so an uncorrectable word keeps its error.
A bit that reads wrong is a hard fault in the polarity that was expected.
Each transparent element with at least one failing bit adds one to
``MARCH_FAIL_COUNT``, is reported to diagnosis and updates ``DIAG_LAST``. A
diagnostic pair is reported once, after element 1, with the failing bits of
both elements merged. Its report updates ``DIAG_LAST`` with or without a
failing bit, and adds one to ``MARCH_FAIL_COUNT`` when it has one. When
element 0 alone fails two or more bits it lists the first two in the fault
table at slot 11. Otherwise element 1 lists the two lowest failing bits of
both elements at its slot 11 when there are two or more.

One pass must detect at least 99% of single-cell stuck-at and transition
faults and at least 90% of intra-word coupling faults (inversion,
idempotent and state coupling between neighbouring bits), counted over faults
in rows in service and in free spares. Retired rows and the home rows of
mapped words are out of service and are not tested.

8.4 Boot March
==============

When ``boot_march_en_i`` is high at reset release, a destructive March C- runs
on the raw 72-bit rows of all banks at once, with backgrounds of all zeros
and the ``0x55`` pattern (every even codeword bit set). It completes both
backgrounds on the 64 spare rows before it touches any home row, and no
repair starts while the spare rows are under test. Until the boot March has
finished, the remap writes no home row, so the victims' home-row tests and
the cancellations of section 8.1 wait for it. A failing spare row is
retired. A failing home row is reported to diagnosis with its failing bits,
and the boot March waits while a report waits. The initialization sweep
follows. From cycle 1, ``MARCH_STATUS.BOOT_RAN`` reads the strap and
``PASS_COUNT`` reads 0. ``BOOT_DONE`` reads 1 when the strap was low, and
otherwise rises when the boot March has finished. The boot March has no
specified duration, and without faults it takes roughly 100,000 cycles.

8.5 Remap table save and restore
================================

Software saves the remap table of a bank by reading ``REMAP_CHANGES``, then
every entry through ``REMAP_INDEX`` and ``REMAP_ENTRY``, then
``REMAP_CHANGES`` again. Equal counts mean that no entry or pointer changed
during the save. The count advances by one in each cycle in which an entry
or a pointer of the bank changes.

Software restores a table after a reset with ``init_hold_i`` high. For each
valid saved entry it writes ``REMAP_ALLOC`` with the bank, the row and the
class, waiting for ``BUSY`` to read 0 between writes, and then sets
``INIT_CTRL.GO``. Each request takes the normal repair path, so the CAM rules
of section 8.1 hold throughout. A restored word may receive another entry
index than the saved one, because retired and failing spares are skipped.
``BUSY`` also stays high while diagnosis holds the request back for room
(section 8.2). A request that diagnosis takes and then defers (section 8.2)
adds one to ``DEFERRED_COUNT``, writes a ``DEFERRED`` record with its bank
and row to the error log and sets ``IRQ_STATUS.DEFERRED``, all after
``BUSY`` has fallen. Diagnosis keeps no trace of a deferred request, so
software writes it again.

8.6 Scrub
=========

The scrub reads words in the background, writes back the ones it finds
correctable and reports the ones whose error comes back. It runs one slot at
a time over the whole block, and a slot serves one logical word through the
remap lookup, so a mapped word is scrubbed in its spare row.

A slot reads the word. The table below gives what follows the read, by its
decode status.

+------------------+---------------------------------------------------------------+
| Read             | Slot                                                          |
+==================+===============================================================+
| clean            | ends                                                          |
+------------------+---------------------------------------------------------------+
| corrected at one | writes the corrected codeword back and reads the word again.  |
| bit              | A clean verify read ends the slot and counts in               |
|                  | ``SCRUB_CE_COUNT``. A verify read corrected again is a        |
|                  | recurring error and is reported to diagnosis, which runs a    |
|                  | diagnostic pair on the word (section 8.2). An uncorrectable   |
|                  | verify read is reported as below, and a verify read corrected |
|                  | at a known pair ends the slot without a report.               |
+------------------+---------------------------------------------------------------+
| known pair       | ends without a write-back, because diagnosis already holds    |
|                  | both bits                                                     |
+------------------+---------------------------------------------------------------+
| uncorrectable    | reports the word to diagnosis like an uncorrectable host read |
|                  | and counts in ``SCRUB_UE_COUNT``. Nothing is written.         |
+------------------+---------------------------------------------------------------+

The write-back is dropped, and the slot ends without a report, when a host
write to the word entered the bank's pipeline after the slot's read.
The host write
always wins, and the scrub never writes data older than the host's. A slot
never takes the word lock, and host beats to the word pass between its
accesses. A recurring error is not counted as a hard fault by itself,
because a soft flip that lands between the write-back and the verify read
looks the same. The diagnostic pair proves the hard bits, and a bit it
proves counts as a hard fault (section 8.2).

Two sources start slots. The demand queue goes first, except that a patrol
slot that is due goes before the next demand slot, so a word read corrected
again and again cannot hold the patrol back. Two patrol slots never start in
a row while a demand word is queued, so a patrol slot that lasts longer than
the interval cannot hold the demand queue back either.

* The demand queue holds up to 4 words. A host read beat or the read of a
  partial write whose decode status is corrected at one bit queues its word
  while ``SCRUB_CTRL.DEMAND_EN`` is set, in either ECC mode. A word already
  in the queue is not added again, and a word that finds the queue full is
  dropped and counted in ``DEMAND_DROP_COUNT``. Nothing else is counted
  there (a read with ``DEMAND_EN`` clear, a duplicate or a known pair).
* An uncorrectable word that a bank's event queue hands over (section 8.2)
  is queued whatever ``DEMAND_EN`` says, with the physical row and syndrome
  of the host read, ahead of the corrected words and behind the
  uncorrectable ones. A corrected entry of the same word is replaced by it,
  and a full queue drops its youngest corrected word for it, counted in
  ``DEMAND_DROP_COUNT``. The same word handed over again while queued keeps
  its place and takes the newer read's row and syndrome, and one handed over
  in the cycle its slot starts is queued again. An uncorrectable word that
  finds four uncorrectable words queued is lost and counted in
  ``EVENT_DROP_COUNT``. Its slot reads the word through the remap lookup,
  writes nothing and reports the host read to diagnosis as an uncorrectable
  read, whatever the slot's read finds, because a host write in between can
  hide two stuck cells that only the diagnostic pair proves. The slot counts
  in ``SCRUB_UE_COUNT`` only when its own read is uncorrectable.
* The patrol walks the logical words in address order (word w is row w div 8
  of bank w mod 8, as for the March) while ``SCRUB_CTRL.PATROL_EN`` is set
  and ``STATUS.INIT_DONE`` reads 1. A patrol slot becomes due once
  ``SCRUB_CTRL.INTERVAL`` cycles have passed since the previous patrol slot
  started, or since ``STATUS.INIT_DONE`` rose or ``PATROL_EN`` was set,
  whichever is later. The interval in force is used from the cycle after it
  is written, so a shorter interval written while a slot is waiting can make
  it due at once. Values below 16
  act as 16. The first patrol slot after reset serves word 0. A due slot
  that finds another slot running waits, and it is not skipped. After word
  32,767 the walk starts again at word 0, and ``SCRUB_STATUS.PASS_COUNT``
  adds one when the slot of word 32,767 starts. When ``PATROL_EN`` is set
  again after being cleared, the walk resumes at the word after the last one
  it served.

A report that diagnosis has not yet taken holds the scrub, which starts no
further slot until it is taken, so no finding is lost. At the reset interval
of 1,024 cycles a patrol pass takes about 33.6 million cycles (79 ms at 425
MHz), and the scrub uses under 1% of the slots of any bank.

8.7 Modes and defaults
======================

The table below lists the run-time modes and their values after reset.

======================  ========================  ==========================
Mode                    After reset               Register
======================  ========================  ==========================
Repair policy           SPARE_WHILE_LAST          ``REPAIR_CTRL.POLICY``
Transparent March       on, interval 256          ``MARCH_CTRL``
Detect-only ECC         off                       ``ECC_CTRL.DETECT_ONLY``
Patrol scrub            on, interval 1,024        ``SCRUB_CTRL``
Demand scrub            on                        ``SCRUB_CTRL``
Interrupt sources       ``UNREPAIRED`` enabled    ``IRQ_ENABLE``
======================  ========================  ==========================

-----------
9 Registers
-----------

9.1 Register map
================

The table below lists the registers. Every register is 32 bits wide, and
bits not listed read as zero and ignore writes.

======  ==================  ============  ============  ===============================================
Offset  Name                Access        Reset         Fields
======  ==================  ============  ============  ===============================================
0x000   ID                  RO            0x48464253    block identifier ("HFBS")
0x004   VERSION             RO            0x00020000    release of this register map
0x008   ECC_CTRL            RW            0x00000000    [0] DETECT_ONLY
0x00C   STATUS              RO            0x00000000    [0] INIT_DONE, set when the initialization
                                                        sweep has finished
0x010   HOST_CE_COUNT       RO, W clears  0x00000000    [31:0] corrected host reads
0x014   HOST_UE_COUNT       RO, W clears  0x00000000    [31:0] uncorrectable host reads
0x018   INIT_CTRL           RW            0x00000000    [0] GO, starts a held initialization sweep
0x01C   REPAIR_CTRL         RW            0x00000001    [0] POLICY, 0 UE_ONLY, 1 SPARE_WHILE_LAST
0x020   MARCH_CTRL          RW            0x00010001    [0] ENABLE, [31:8] INTERVAL in cycles
0x024   MARCH_STATUS        RO            section 8.4   [0] BOOT_DONE, [1] BOOT_RAN,
                                                        [31:16] PASS_COUNT
0x028   REMAP_INDEX         RW            0x00000000    [2:0] BANK, [13:8] ENTRY
0x02C   REMAP_ENTRY         RO            0x3F000000    [11:0] ROW, [13:12] STATE, [14] MULTI,
                                                        [15] CANCELLABLE, [23:16] RC2F, [31:24] RC1F
0x030   REMAP_CHANGES       RO            0x00000000    [15:0] change count of the bank
0x034   REMAP_ALLOC         RW            0x00000000    write: [11:0] ROW, [14:12] BANK, [16] MULTI,
                                                        read: [31] BUSY, other bits zero
0x038   REPAIR_COUNT        RO, W clears  0x00000000    [31:0] completed repairs
0x03C   UNREPAIRED_COUNT    RO, W clears  0x00000000    [31:0] multi-fault words left unrepaired
0x040   MARCH_FAIL_COUNT    RO, W clears  0x00000000    [31:0] element reports with a failing bit
0x044   DIAG_LAST           RO            0x00000000    [2:0] BANK, [15:4] ROW, [22:16] COUNT,
                                                        [25:24] CLASS
0x048   SCRUB_CTRL          RW            0x00040003    [0] PATROL_EN, [1] DEMAND_EN,
                                                        [31:8] INTERVAL in cycles
0x04C   SCRUB_STATUS        RO            0x00000000    [31:16] PASS_COUNT
0x050   SCRUB_CE_COUNT      RO, W clears  0x00000000    [31:0] scrub slots that wrote back a
                                                        corrected word
0x054   SCRUB_UE_COUNT      RO, W clears  0x00000000    [31:0] scrub reads found uncorrectable
0x058   DEMAND_DROP_COUNT   RO, W clears  0x00000000    [31:0] corrected words dropped from the
                                                        demand queue
0x05C   EVENT_DROP_COUNT    RO, W clears  0x00000000    [31:0] host read events lost by full bank
                                                        event queues and the demand queue
0x060   DEFERRED_COUNT      RO, W clears  0x00000000    [31:0] findings and allocation requests
                                                        deferred for lack of diagnosis room
0x064   IRQ_STATUS          RW1C          0x00000000    interrupt sources, section 9.6
0x068   IRQ_ENABLE          RW            0x00000002    one enable per IRQ_STATUS bit
0x06C   ERRLOG_STATUS       RO            0x00000000    [5:0] LEVEL, records held
0x070   ERRLOG_DROP_COUNT   RO, W clears  0x00000000    [31:0] records lost on a full log
0x074   ERRLOG_DATA0        RO            0x00000000    oldest record, first word (section 9.5)
0x078   ERRLOG_DATA1        RO, R pops    0x00000000    oldest record, second word; the read
                                                        removes the record
======  ==================  ============  ============  ===============================================

9.2 Counters
============

The eleven counters saturate at ``0xFFFFFFFF``, and any write to a counter
clears it, whatever the write data and strobes.

``HOST_CE_COUNT`` and ``HOST_UE_COUNT`` count bank reads on behalf of the
host, that is read beats and the reads of partial writes, by the class of the
syndrome. A read corrected at one bit or at a known pair adds one to
``HOST_CE_COUNT``, and an uncorrectable read adds one to ``HOST_UE_COUNT``.
Detect-only mode changes the response of a corrected read, not the counter
that counts it. An APB read whose setup phase follows the R handshake of a
beat, or the B handshake of a partial write, includes that read's count.

``REPAIR_COUNT`` adds one for each migration, re-home or software allocation
that completes with the word in a spare. ``UNREPAIRED_COUNT`` adds one for
each multi-fault word left unrepaired (section 8.1 and 8.2).
``MARCH_FAIL_COUNT`` adds one for each element report with at least one
failing bit. Boot March failures are not counted.

``SCRUB_CE_COUNT`` adds one for each scrub write-back whose verify read was
clean, and ``SCRUB_UE_COUNT`` for each slot read or verify read that was
uncorrectable. ``DEMAND_DROP_COUNT``, ``EVENT_DROP_COUNT`` and
``DEFERRED_COUNT`` count what sections 8.2 and 8.6 give, and
``ERRLOG_DROP_COUNT`` counts the records of section 9.5 lost on a full log.

9.3 Control and status fields
=============================

``INIT_CTRL.GO`` is an ordinary read-write bit. When ``init_hold_i`` was high
at reset release, the first write that sets it starts the sweep. Clearing it
afterwards does not stop the sweep, and with ``init_hold_i`` low it has no
effect.

``MARCH_CTRL.INTERVAL`` reads back as written, and values below 16 act as 16.
At 256 a pass takes about 16.8 million cycles, and at 16 about 1.05 million.
Clearing ``ENABLE`` lets a running element finish and starts no further pass
element. ``PASS_COUNT`` wraps at 16 bits.

``REMAP_ENTRY`` shows the entry selected by ``REMAP_INDEX`` in any APB read
that follows the write of the index. ``STATE`` is 0 free, 1 valid and 2
retired, and ``ROW``, ``MULTI`` and ``CANCELLABLE`` are meaningful only for a
valid entry. ``RC2F`` and ``RC1F`` are the bank's pointers as signed bytes,
so RC1F reads ``0xFF`` when it has passed entry 0. ``REMAP_CHANGES`` belongs
to the bank in ``REMAP_INDEX.BANK``.

A write to ``REMAP_ALLOC`` while ``BUSY`` reads 0 places an allocation request
(section 8.5), and ``BUSY`` reads 1 until diagnosis has taken it.

``SCRUB_CTRL.INTERVAL`` reads back as written, and values below 16 act as 16.
``SCRUB_STATUS.PASS_COUNT`` wraps at 16 bits.

``DIAG_LAST`` describes the last element report sent to diagnosis. ``COUNT``
is the number of failing bits of that element, or of the two elements of a
diagnostic pair merged, and ``CLASS`` is 0 for none, 1 for one bit, 2 for
two or more and 3 when R1 (element 0's for a pair) was uncorrectable and
fewer than two bits failed.

9.4 APB behaviour
=================

The APB port follows APB4 with no wait states. ``apb_pready_o`` is high in
every access phase, and a transfer takes two cycles. The rules below complete
the register map.

* An address that is not exactly one of the offsets of section 9.1,
  unaligned addresses included, is unmapped. A read or write to it answers
  with ``apb_pslverr_o`` high, a read returns zero, and nothing changes.
* A write to a read-only register other than a counter is ignored and
  answered without error.
* On ECC_CTRL, INIT_CTRL, REPAIR_CTRL, MARCH_CTRL, REMAP_INDEX, SCRUB_CTRL
  and IRQ_ENABLE, byte lanes
  whose ``apb_pstrb_i`` bit is low keep their value. A write to
  ``REMAP_ALLOC`` takes the whole word. ``apb_pstrb_i`` is ignored on reads.
* A write to ``IRQ_STATUS`` clears each bit written as one in a byte lane
  whose ``apb_pstrb_i`` bit is high.
* ``apb_pslverr_o`` is low in every access phase to a mapped address, except
  for a refused ``REMAP_ALLOC`` write.

9.5 Error log
=============

The error log is a FIFO of 32 records. Diagnosis writes one record for each
event and outcome of the kind table below, in the order it takes them, and
up to two records enter in one cycle. A record is read in two APB
reads: ``ERRLOG_DATA0`` gives its first word and leaves it in place, and
``ERRLOG_DATA1`` gives its second word and removes it. Both read zero while
the log is empty, and a read of ``ERRLOG_DATA1`` then removes nothing.
``ERRLOG_STATUS.LEVEL`` gives the number of records held. A record that
finds the log full is dropped (section 7). The last 4 places are kept for
the kinds HOST_UE, SCRUB_UE, UNREPAIRED and DEFERRED, so a record of any
other kind is dropped once 28 records are held. A flood of corrected reads
therefore never crowds out an unrepaired word.

In one cycle a pop is applied before the pushes, so a full log read by
``ERRLOG_DATA1`` takes a record in the same cycle. Of two records entering in
one cycle, the record of the event diagnosis took goes ahead of the record of
an outcome, and when only one place is left the first of the two enters. A
record is visible to an ``ERRLOG_DATA0`` read whose setup phase follows the
cycle it entered. The table below gives the fields of a record.

========  =======  ==========================================================
Word      Bits     Field
========  =======  ==========================================================
DATA0     [3:0]    KIND, from the table below
DATA0     [6:4]    BANK
DATA0     [7]      SPARE, the word was read from a spare row
DATA0     [19:8]   ROW, the logical row
DATA0     [26:20]  BIT, the corrected bit, or the lowest failing bit
DATA1     [7:0]    SYNDROME
DATA1     [15:8]   COUNT, the failing bits of an element, pair or boot read
DATA1     [21:16]  ENTRY, the remap entry that now serves the word
========  =======  ==========================================================

The table below gives the kinds and which fields each one fills. Fields
that a kind does not fill read zero.

====  ===============  ===================================================  =====================
KIND  Name             Written when                                         Fields
====  ===============  ===================================================  =====================
1     HOST_CE          a host read or partial-write read event, corrected   SPARE, BIT, SYNDROME
                       at one bit or at a known pair, reaches diagnosis
2     HOST_UE          the same, uncorrectable                              SPARE, SYNDROME
3     SCRUB_CE         a scrub write-back had a clean verify read           SPARE, BIT, SYNDROME
4     SCRUB_UE         a scrub read was uncorrectable                       SPARE, SYNDROME
5     SCRUB_RECUR      a scrub verify read was corrected again              SPARE, BIT, SYNDROME
6     MARCH            an element report reaches diagnosis (a transparent   SPARE, BIT, COUNT
                       element with a failing bit, or a diagnostic pair,
                       one record for both elements)
7     BOOT             a boot March read of a home row failed               BIT, COUNT
8     REPAIRED         a migration, re-home or software allocation put the  ENTRY
                       word in a spare
9     UNREPAIRED       a multi-fault word was found unrepaired (8.1)
10    DEFERRED         a finding or an allocation request was deferred
                       for lack of room (8.2, 8.5)
====  ===============  ===================================================  =====================

BANK and ROW are filled for every kind. A host read event lost or merged in
its bank queue writes no record. One handed to the demand queue writes its
``HOST_UE`` record, with the syndrome and spare flag of the host read, when
its scrub slot reports it, and that slot writes no ``SCRUB_UE`` record. For a known pair BIT is zero. A
BOOT record is written for each failing boot read, so a row that fails in
several reads writes several.

9.6 Interrupt
=============

``irq_o`` is high while any bit of ``IRQ_STATUS`` and the same bit of
``IRQ_ENABLE`` are both set. It follows the registers one cycle later. An
event sets its ``IRQ_STATUS`` bit, which stays set until software writes a
one to it. ``LOG_PENDING`` is a level instead: it reads 1 while the error
log holds a record, and a write has no effect on it. The table below gives
the sources.

===  ===============  ================================================================
Bit  Name             Set when
===  ===============  ================================================================
0    HOST_UE          a host read beat or partial-write read is uncorrectable
1    UNREPAIRED       a multi-fault word is found unrepaired (section 8.1)
2    DEFERRED         a finding or an allocation request is deferred for lack of
                      diagnosis room (sections 8.2 and 8.5)
3    LOG_OVERFLOW     a record is dropped on a full error log
4    LOG_PENDING      the error log holds a record (level)
5    SCRUB_UE         a scrub read is uncorrectable
6    REPAIRED         a repair puts a word in a spare (as ``REPAIR_COUNT``)
7    MARCH_FAIL       an element report counted in ``MARCH_FAIL_COUNT``
8    FAULT_FULL       a fault-table entry could not be written because the bank's
                      table held 4 other rows (section 6.4)
===  ===============  ================================================================

After reset only ``UNREPAIRED`` is enabled. A status bit is set by its event
whether or not it is enabled, so enabling a bit whose event has already
happened raises ``irq_o`` at once.

An event sets its status bit at the same clock edge at which it adds to its
counter of section 9.2 (``HOST_UE_COUNT``, ``UNREPAIRED_COUNT``,
``DEFERRED_COUNT``, ``ERRLOG_DROP_COUNT``, ``SCRUB_UE_COUNT``,
``REPAIR_COUNT`` and ``MARCH_FAIL_COUNT``), and ``LOG_PENDING`` changes at
the same edge as ``ERRLOG_STATUS.LEVEL``. A read of one of the pair that
follows a read showing the event in the other therefore shows it too, unless
a write cleared it in between.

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

The reliability functions around the array (repair into spares, transparent
March test, patrol scrub and diagnosis) are specified here so that the ports
and registers can be verified against one document. Not all of them are in
the RTL of this release.

1.1 Release contents
====================

The table below lists which features the RTL of this release contains. A
feature marked planned is specified in this document and in the architecture
document, but it is not built, and nothing in this release may be taken to
depend on it.

+------------------------------------+----------+----------------------------------------------+
| Feature                            | State    | Remarks                                      |
+====================================+==========+==============================================+
| AXI4 slave, INCR and WRAP bursts,  | built    |                                              |
| 8 reads and 8 writes outstanding   |          |                                              |
+------------------------------------+----------+----------------------------------------------+
| Eight bank pipelines with SEC-DED  | built    |                                              |
| correction                         |          |                                              |
+------------------------------------+----------+----------------------------------------------+
| Detect-only ECC mode               | built    |                                              |
+------------------------------------+----------+----------------------------------------------+
| Partial writes as                  | built    | With the in-flight write table.              |
| read-modify-write                  |          |                                              |
+------------------------------------+----------+----------------------------------------------+
| Fault table and known-pair         | built    | Inside each bank. No unit at the top level   |
| correction                         |          | fills it yet, so host traffic never meets a  |
|                                    |          | known pair.                                  |
+------------------------------------+----------+----------------------------------------------+
| Word lock, sequences, scrub watch  | built    | Inside each bank. At the top level only the  |
| and maintenance ports              |          | initialization sweep uses them.              |
+------------------------------------+----------+----------------------------------------------+
| Initialization sweep,              | built    |                                              |
| ``init_hold_i`` and                |          |                                              |
| ``INIT_CTRL.GO``                   |          |                                              |
+------------------------------------+----------+----------------------------------------------+
| Registers of section 9.1           | built    |                                              |
+------------------------------------+----------+----------------------------------------------+
| Remap CAM, spare test, migration,  | planned  | No host address is served from a spare.      |
| cancellation and re-home           |          |                                              |
+------------------------------------+----------+----------------------------------------------+
| Transparent March and boot March   | planned  | ``boot_march_en_i`` has no effect.           |
+------------------------------------+----------+----------------------------------------------+
| Patrol and demand scrub            | planned  |                                              |
+------------------------------------+----------+----------------------------------------------+
| Diagnosis CAM and repair policy    | planned  |                                              |
+------------------------------------+----------+----------------------------------------------+
| Error-log FIFO and interrupt       | planned  | ``irq_o`` stays low.                         |
| sources                            |          |                                              |
+------------------------------------+----------+----------------------------------------------+
| Remap table save and restore       | planned  | ``init_hold_i`` already holds the sweep for  |
|                                    |          | it.                                          |
+------------------------------------+----------+----------------------------------------------+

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
                                     (planned, ignored in this release)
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
``irq_o``              out    1      interrupt, active high, level
                                     (planned sources, low in this release)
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

A reset abandons every transaction in flight. Accepted transactions get no
response, and queued W beats are discarded. The reset returns every register
to its reset value and clears the in-flight write table, the word lock, the
fault tables and, once they are built, the remap CAM, the diagnosis CAM and
the error log. The array itself is not reset, but the initialization sweep
writes every logical word before the AXI port opens, so after any reset
every word reads as zero. A master that is not reset with the block must
treat its outstanding transactions as lost.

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
``init_hold_i`` at reset release   Sweep start
=================================  ==================================================
low                                at reset release
high                               after the access phase of the first APB write
                                   that sets ``INIT_CTRL.GO``
=================================  ==================================================

The sweep finishes within 4,200 cycles of its start. ``STATUS.INIT_DONE``
then reads 1, and from then on the AXI port accepts transfers. No AXI
handshake completes while ``STATUS.INIT_DONE`` reads 0. The APB port is fully
served while the sweep waits and while it runs. With ``init_hold_i`` high,
software restores a saved remap table first and then writes ``GO``. The
restore path is planned, so in this release the hold only delays the sweep.

When ``boot_march_en_i`` is high at reset release, the destructive boot March
of section 8.2 will run before the sweep. In this release the strap is
ignored.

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
addressed bytes carry the memory contents. Narrow write beats of one burst
that fall in the same word are merged into one word access with the strobes
OR-ed. A write access with all eight strobes set is a full write. Any other
strobe pattern, all zero included, makes the access a read-modify-write. A
read-modify-write with all strobes low still reads and checks the word and
writes it back unchanged.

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
whether the word was clean or corrected and in either ECC mode. Contention
only adds cycles, and the order of section 5.2 is kept.

The write response is sent after every beat of the burst has been accepted
by its bank and the read of every partial beat has been checked. Its latency
is not fixed.

The port can hand one read beat and one write beat to the banks per cycle.
Uniform random full-word traffic must sustain at least 0.9 beats per cycle,
counting R and W beats together. Once they are built, this holds with the
patrol scrub at its default rate and the transparent March running.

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
and a zero syndrome is clean whatever the fault table holds. Every double-bit error outside a known
pair is detected. In this release no unit at the top level fills the fault
table, so host reads see only the clean, corrected and uncorrectable cases.

6.5 Detect-only mode
====================

With ``ECC_CTRL.DETECT_ONLY`` set, a host read beat or the read of a partial
write treats every nonzero syndrome as an error. The read beat answers SLVERR
with RDATA zero, and a partial write leaves the word unchanged and answers
SLVERR. Full writes are not affected. The maintenance functions (sweep,
scrub, March, repair) keep correcting in this mode.

-----------------------------------------
7 Requests that meet on one word or unit
-----------------------------------------

The port behaves as if every beat took effect on its word at one instant
between its address handshake (and, for a write, its W handshake) and its
response. The table below gives the outcome wherever requests can meet. A
case marked planned involves a function of section 8 and is not built yet.

+--------------------------------+------------------------------------------------------+
| Case                           | Outcome                                              |
+================================+======================================================+
| Read and write to one word,    | Either order. Each read beat returns the whole old   |
| both outstanding               | word or the whole new word, never a mix of the two.  |
+--------------------------------+------------------------------------------------------+
| Read whose AR handshake        | The read sees that write.                            |
| follows the B handshake of a   |                                                      |
| write                          |                                                      |
+--------------------------------+------------------------------------------------------+
| Two writes to one word, full   | They take effect in AW acceptance order. A partial   |
| or partial                     | write merges into the word as the earlier write left |
|                                | it.                                                  |
+--------------------------------+------------------------------------------------------+
| Partial write to an            | The beat answers SLVERR and changes nothing. Reads   |
| uncorrectable word             | keep answering SLVERR until a full write replaces    |
|                                | the word.                                            |
+--------------------------------+------------------------------------------------------+
| Partial writes in one bank     | At most 4 are in flight per bank. A further partial  |
|                                | beat to that bank waits.                             |
+--------------------------------+------------------------------------------------------+
| Read beat and write beat to    | The bank takes them in turn, alternating when both   |
| one bank in one cycle          | keep wanting it. Either order if they are to one     |
|                                | word.                                                |
+--------------------------------+------------------------------------------------------+
| AXI request during the         | It waits. No handshake completes before              |
| initialization sweep           | ``STATUS.INIT_DONE`` reads 1.                        |
+--------------------------------+------------------------------------------------------+
| Mode change by APB write       | Transactions whose address handshake follows the     |
|                                | access phase of the APB write use the new mode on    |
|                                | every beat. Beats of transactions accepted earlier   |
|                                | may use either mode, each beat one or the other.     |
+--------------------------------+------------------------------------------------------+
| Counter event in the cycle of  | The event is either counted after the clear or lost. |
| a clearing write               | Events of later cycles are always counted.           |
+--------------------------------+------------------------------------------------------+
| Host beat on a word locked by  | The host beat waits at most 12 cycles. It passes     |
| maintenance (planned)          | before any new lock on that word is taken, and a     |
|                                | host write that waited on a March element lands      |
|                                | after the restore.                                   |
+--------------------------------+------------------------------------------------------+
| Scrub write-back and host      | The host write wins. The write-back is dropped when  |
| write to one word (planned)    | a host write to the word was accepted after the      |
|                                | scrub read.                                          |
+--------------------------------+------------------------------------------------------+
| Migration, cancellation or     | No write is lost. Host beats to the word wait on the |
| re-home and host traffic       | lock and then use the word in its new row.           |
| (planned)                      |                                                      |
+--------------------------------+------------------------------------------------------+

---------------------------------------------
8 Reliability functions (planned, not built)
---------------------------------------------

This section states what the ports and registers will show once the later
units are built. None of it is in this release's RTL. The repair scheme
follows "Reliability of ECC-Based Memory Architectures with Online
Self-Repair Capabilities", sections "Proposed Online Repair Scheme" and
"Remap CAM Strategy", with SEC-DED in place of SEC and with online testing.

8.1 Repair
==========

Each bank has a 64-entry remap CAM filled from both ends. Words with two or
more hard faults take entries from index 0 upward, single-fault words from
index 63 downward. Under the policy UE_ONLY only multi-fault words are
repaired. Under SPARE_WHILE_LAST single-fault words are also repaired while
entries last, and a multi-fault word may cancel a single-fault repair when
the CAM is full. The rules below are visible to verification.

* A word found with two hard faults is served from a spare within 256 cycles
  of the read that found it, under any host traffic, and no write is lost.
* Until then it is read through the fault table, so reads return correct
  data with OKAY.
* A multi-fault word that finds the CAM full with no single-fault entry left
  to cancel is logged as unrepaired and raises the interrupt.
* A multi-fault repair whose row has no fault-table entry first runs a March
  element on the row, which records the pair, so the migration copies
  corrected data.
* A cancellation whose spare read is uncorrectable writes nothing. The
  mapping stays, the entry joins the multi-fault region and the next victim
  is tried.
* A mapped word is re-homed only for hard bits proven in its spare by a
  March element or a scrub verify read. An uncorrectable read alone is logged
  and triggers a March element on that spare.
* A spare is tested before use, and each address is mapped at most once.

8.2 Test
========

The transparent March runs one element at a time on one word, holding that
word for at most 12 cycles. One pass must detect at least 99% of
single-cell stuck-at and transition faults and at least 90% of intra-word
coupling faults. When an element's first read is correctable, it restores
the corrected codeword, so a readable word stays readable. The boot March,
run when ``boot_march_en_i`` is high, tests all spare rows with both
backgrounds before any home row, so repairs made during it never write a row
still under test.

8.3 Scrub
=========

The patrol reads one word every SCRUB_INTERVAL cycles (1,024 after reset)
and writes a corrected word back. A host read that returns a corrected word
queues that word for a demand scrub. A write-back is dropped when a host
write to the word was accepted after the scrub read.

8.4 Modes and defaults
======================

The planned controls and their values after reset are listed below.

======================  ======================
Control                 After reset
======================  ======================
Repair policy           SPARE_WHILE_LAST
Patrol scrub            on, interval 1,024
Demand scrub            on
Transparent March       on, interval 256
Detect-only ECC         off
======================  ======================

Policy changes apply from the next repair decision, and existing repairs
stay. Interval changes apply from the next timer expiry. The registers for
these controls, the error log, the interrupt enable and status and the remap
table save and restore are assigned offsets when they are built.

-----------
9 Registers
-----------

9.1 Register map
================

The table below lists the registers of this release. Every register is 32
bits wide, and bits not listed read as zero and ignore writes.

======  ===============  ============  ============  ===============================================
Offset  Name             Access        Reset         Fields
======  ===============  ============  ============  ===============================================
0x000   ID               RO            0x48464253    block identifier ("HFBS")
0x004   VERSION          RO            0x00010000    release of this register map
0x008   ECC_CTRL         RW            0x00000000    [0] DETECT_ONLY
0x00C   STATUS           RO            0x00000000    [0] INIT_DONE, set when the initialization
                                                     sweep has finished
0x010   HOST_CE_COUNT    RO, W clears  0x00000000    [31:0] corrected host reads
0x014   HOST_UE_COUNT    RO, W clears  0x00000000    [31:0] uncorrectable host reads
0x018   INIT_CTRL        RW            0x00000000    [0] GO, starts a held initialization sweep
======  ===============  ============  ============  ===============================================

The two counters count bank reads on behalf of the host, that is read beats
and the reads of partial writes, by the class of the syndrome. A read
corrected at one bit or at a known pair adds one to HOST_CE_COUNT, and an
uncorrectable read adds one to HOST_UE_COUNT. Detect-only mode changes the
response of a corrected read, not the counter that counts it. Both
saturate at ``0xFFFFFFFF``. Any write to a counter clears it, whatever the
write data and strobes. An APB read whose setup phase follows the R
handshake of a beat, or the B handshake of a partial write, includes that
read's count.

``INIT_CTRL.GO`` is an ordinary read-write bit. When ``init_hold_i`` was high
at reset release, the first write that sets it starts the sweep. Clearing it
afterwards does not stop the sweep, and with ``init_hold_i`` low it has no
effect.

9.2 APB behaviour
=================

The APB port follows APB4 with no wait states. ``apb_pready_o`` is high in
every access phase, and a transfer takes two cycles. The rules below complete
the register map.

* An address that is not exactly one of the offsets of section 9.1,
  unaligned addresses included, is unmapped. A read or write to it answers
  with ``apb_pslverr_o`` high, a read returns zero, and nothing changes.
* A write to ID, VERSION or STATUS is ignored and answered without error.
* On ECC_CTRL and INIT_CTRL, byte lanes whose ``apb_pstrb_i`` bit is low keep
  their value. ``apb_pstrb_i`` is ignored on reads.
* ``apb_pslverr_o`` is low in every access phase to a mapped address.

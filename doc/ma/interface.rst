Gerlach-DPRS match-action stage interface specification
=======================================================

The match-action stage takes one PHV at a time from the parser or from an
earlier stage, builds a key from four of its containers, looks the key up in
an exact-match table of two ways, runs the action that the lookup selects, and
hands the PHV on to the deparser or to a later stage. An action rewrites up to
four containers, sets and clears validity bits, can replace the emit program
index, and drives two stateful ALUs, each of which reads, updates and writes
back one 64-bit word of its own register array.

The PHV ports are the same as the parser's PHV output and the deparser's PHV
input (see the deparser's interface specification, PHV and metadata), so
parser, stage and deparser connect directly and stages can be chained. The
stage never reads payload and never changes P, C or m.

The stage has one clock (``i_clk``, 320 MHz) and one synchronous active-low
reset (``i_rst_n``). The APB port runs on the same clock.

Ports
-----

All inputs are sampled on the rising edge of ``i_clk``. Every output is driven
from a register. No output depends combinationally on an input, with one
exception: ``i_rst_n`` forces ``o_phv_ready``, ``o_phv_valid`` and
``o_pready`` low (see Reset).

Port timing holds at the slow and the fast corner alike. Hold counts from the
rising edge of ``i_clk`` at the block's clock pin: an input must stay stable
until 130 ps after it, and every output stays stable until 130 ps after it.
Setup counts from the edge at the block's flops and assumes that your clock
tree reaches the flops that drive and take the ports at the same time. An
input must be valid 1,250 ps after that edge, and an output is valid 1,875 ps
after it.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_test_enable``
     - in
     - 1
     - Scan test enable. Hold it low in operation and high during scan shift,
       where it forces every internal clock gate open
   * - ``i_phv_valid``
     - in
     - 1
     - PHV transfer offered
   * - ``o_phv_ready``
     - out
     - 1
     - PHV transfer accepted when high together with ``i_phv_valid``
   * - ``i_phv_data``
     - in
     - 1792
     - PHV, byte b at ``i_phv_data[8*b +: 8]``
   * - ``i_phv_bitmap``
     - in
     - 32
     - Header validity bitmap
   * - ``i_phv_prog``
     - in
     - 4
     - Emit program index
   * - ``i_phv_offset``
     - in
     - 8
     - Payload offset P
   * - ``i_phv_l4_csum``
     - in
     - 16
     - Original L4 checksum C
   * - ``i_phv_l4_sum``
     - in
     - 16
     - Covered sum m
   * - ``i_phv_error``
     - in
     - 1
     - The PHV comes from a packet in error
   * - ``o_phv_valid``
     - out
     - 1
     - PHV transfer offered
   * - ``i_phv_ready``
     - in
     - 1
     - PHV transfer accepted when high together with ``o_phv_valid``
   * - ``o_phv_data``, ``o_phv_bitmap``, ``o_phv_prog``
     - out
     - 1792, 32, 4
     - PHV, bitmap and program index after the action
   * - ``o_phv_offset``, ``o_phv_l4_csum``, ``o_phv_l4_sum``
     - out
     - 8, 16, 16
     - P, C and m as received
   * - ``o_phv_error``
     - out
     - 1
     - Error flag as received
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB select, enable and write
   * - ``i_paddr``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``i_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``
     - out
     - 1
     - APB ready
   * - ``o_pslverr``
     - out
     - 1
     - APB error, valid with ``o_pready``

Both PHV ports follow the AXI4-Stream handshake. Once ``o_phv_valid`` is high
it stays high, with every output of the port stable, until the transfer is
taken. Every PHV accepted leaves exactly once, in the order of acceptance.

Containers
----------

The PHV holds 96 containers, numbered as follows. The first byte of a
container is its most significant byte.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Numbers
     - Width
     - PHV bytes of container n
   * - 0 to 31
     - 8 bits
     - n
   * - 32 to 63
     - 16 bits
     - 32 + 2(n - 32) and the byte after it
   * - 64 to 95
     - 32 bits
     - 96 + 4(n - 64) and the three bytes after it

Container fields in registers are 7 bits wide. Where a container is read (a key
word, a stateful operand or ALU source A), its value is zero-extended to
32 bits at the top, and a number of 96 or more reads as zero. Where a container
is written (an ALU destination), a number of 96 or more writes nothing.

What happens to a PHV
---------------------

Every PHV uses the configuration bank that was active in the cycle of its
handshake, from its gateway to its last operation (see Configuration banks).
Below, every configuration register is the one of that bank.

Gateway
~~~~~~~

The PHV is looked up when ``(bitmap & GW_MASK) == GW_VALUE`` and its error flag
is clear. Otherwise it bypasses the stage: it leaves unchanged, with its error
flag, it touches no register array, and it is counted in CNT_BYPASS. A PHV
with its error flag set also sets ERR_STATUS.INPUT_ERROR. Note that a GW_VALUE
bit outside GW_MASK makes every PHV bypass.

Key
~~~

Key word w (0 to 3) is the container named by KEY_SEL.WORDw. The 128-bit key
is ``{word0, word1, word2, word3}``, so key byte 0 is the most significant
byte of word 0 and key byte 15 the least significant byte of word 3. The match
key is the key AND MATCH_MASK and the register key the key AND REG_MASK, where
MATCH_MASKw and REG_MASKw hold the mask of key word w.

Hashes
~~~~~~

Each index is a CRC over the 16 bytes of a key, in key byte order, each byte
most significant bit first, with a zero initial value, no reflection and no
final XOR. The degree of each generator equals the width of its index.

.. list-table::
   :header-rows: 1
   :widths: 25 20 25 30

   * - Index
     - Over
     - Generator
     - Value without the top term
   * - Way A row (8 bits)
     - match key
     - x^8 + x^2 + x + 1
     - 0x07
   * - Way B row (8 bits)
     - match key
     - x^8 + x^4 + x^3 + x^2 + 1
     - 0x1D
   * - Array 0 index (9 bits)
     - register key
     - x^9 + x^4 + 1
     - 0x011
   * - Array 1 index (9 bits)
     - register key
     - x^9 + x^8 + x^4 + 1
     - 0x111

Each of these CRCs maps every 8-bit span of a key one to one, so keys that
differ only in one byte land on 256 different rows of each way and on 256
different words of each array. The way A CRC is CRC-8/SMBUS. Test vectors, with
the key written as 32 hex digits from key byte 0:

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 14 14

   * - Key
     - Way A
     - Way B
     - Array 0
     - Array 1
   * - ``00000000000000000000000000000000``
     - 0x00
     - 0x00
     - 0x000
     - 0x000
   * - ``00000000000000000000000000000001``
     - 0x07
     - 0x1D
     - 0x011
     - 0x111
   * - ``000102030405060708090a0b0c0d0e0f``
     - 0x41
     - 0x42
     - 0x00D
     - 0x022
   * - ``ffffffffffffffffffffffffffffffff``
     - 0xFA
     - 0xC5
     - 0x08F
     - 0x1D3
   * - ``0a0000010a00000204d2162e11000000``
     - 0xE8
     - 0x4A
     - 0x1C0
     - 0x09C
   * - ``c0a80a2a000000000000000000000000``
     - 0x6A
     - 0xE5
     - 0x003
     - 0x081

Match
~~~~~

The table has two ways, A and B, of 256 rows each. A row holds a 128-bit key,
a 4-bit action number, 32 bits of action data and one valid bit for each bank.
The PHV reads row ``hashA`` of way A and row ``hashB`` of way B. A row hits
when its valid bit of the PHV's bank is set and its key equals the match key.
Store keys already masked, because the stored key is compared whole.

* Only way A hits, or both hit: way A's action number and data are taken. Both
  hitting also sets ERR_STATUS.DUP_HIT.
* Only way B hits: way B's action number and data are taken.
* Neither hits: DEFAULT_ACTION and DEFAULT_DATA are taken.

A hit is counted in CNT_HIT and a miss in CNT_MISS.

Action
~~~~~~

The action number selects one of the 16 action words of the PHV's bank. When
that word's valid bit is clear, the PHV leaves unchanged, touches no register
array, and ERR_STATUS.NO_ACTION is set. Otherwise the stateful instructions,
the four ALU operations and the metadata operations of the word are applied,
as described below. The fields of the action word are listed under Action
words.

Stateful ALUs
~~~~~~~~~~~~~

Stateful ALU i (0 or 1) owns register array i of 512 words of 64 bits. Bits
31:0 of a word are its lo half and bits 63:32 its hi half. An instruction with
ENABLE clear does nothing and outputs zero. An enabled instruction works as
follows.

1. The index is the array's hash (INDEX_SRC = 0) or bits 8:0 of the action
   data (INDEX_SRC = 1).
2. The operand is the container OPND_CONT (OPND_SRC = 0), the action data
   (OPND_SRC = 1) or the instruction's CONST (OPND_SRC = 2 or 3).
3. The word is read. It holds the result of every earlier update (see
   Ordering).
4. The condition compares lo with the operand, unsigned.
5. lo is updated by LO_TRUE when the condition holds and by LO_FALSE when it
   does not. hi is updated by HI_TRUE or HI_FALSE in the same way. Both halves
   are written back.
6. The output is selected by OUT_SEL.

.. list-table:: Conditions (COND)
   :header-rows: 1
   :widths: 15 20 65

   * - Code
     - Name
     - Holds when
   * - 0
     - ALWAYS
     - always
   * - 1
     - EQ
     - lo == operand
   * - 2
     - NE
     - lo != operand
   * - 3
     - LT
     - lo < operand
   * - 4
     - GE
     - lo >= operand
   * - 5 to 7
     - NEVER
     - never

.. list-table:: Update kinds (LO_TRUE, LO_FALSE, HI_TRUE, HI_FALSE), h being the half's old value
   :header-rows: 1
   :widths: 12 14 74

   * - Code
     - Name
     - New value of the half, modulo 2^32
   * - 0
     - KEEP
     - h
   * - 1
     - SET
     - operand
   * - 2
     - ADD
     - h + operand
   * - 3
     - SUB
     - h - operand
   * - 4
     - INC
     - h + 1
   * - 5
     - MAX
     - the larger of h and operand, unsigned
   * - 6
     - MIN
     - the smaller of h and operand, unsigned
   * - 7
     - OR
     - h | operand
   * - 8
     - CLEAR
     - 0
   * - 9
     - CARRY
     - for hi, h + the carry out of lo's update. For lo, h
   * - 10 to 15
     - KEEP
     - h

The carry out of lo's update is 1 when lo's update is ADD and lo + operand is
2^32 or more, or when it is INC and lo is 0xFFFFFFFF. It is 0 for every other
update kind.

.. list-table:: Output select (OUT_SEL)
   :header-rows: 1
   :widths: 15 20 65

   * - Code
     - Name
     - Output
   * - 0
     - OLD_LO
     - lo as read
   * - 1
     - OLD_HI
     - hi as read
   * - 2
     - NEW_LO
     - lo as written back
   * - 3
     - NEW_HI
     - hi as written back
   * - 4
     - COND
     - 1 when the condition holds, 0 otherwise
   * - 5 to 7
     - ZERO
     - 0

Some uses:

* A per-flow packet and byte counter in one word: INDEX_SRC hash, OPND_SRC the
  length container, COND ALWAYS, LO_TRUE INC, HI_TRUE ADD.
* A 64-bit byte counter: LO_TRUE ADD, HI_TRUE CARRY.
* One row of a count-min sketch with a threshold flag: OPND_SRC CONST with the
  threshold, COND GE, LO_TRUE and LO_FALSE INC, OUT_SEL COND.
* A Bloom filter bit: INDEX_SRC hash, LO_TRUE OR with a constant of 1, OUT_SEL
  OLD_LO.
* A maximum tracker: LO_TRUE MAX.

ALU operations
~~~~~~~~~~~~~~

Each of the four operations j (0 to 3) computes a 32-bit result R from source
A, the container SRC_A (zero when SRC_A is 96 or more), and source B:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - SRC_B
     - Name
     - Source B
   * - 0
     - CONST
     - The operation's CONST
   * - 1
     - DATA
     - The action data
   * - 2
     - SALU0
     - The output of stateful ALU 0
   * - 3
     - SALU1
     - The output of stateful ALU 1

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - OP
     - Name
     - R, modulo 2^32
   * - 0
     - SET
     - B
   * - 1
     - ADD
     - A + B
   * - 2
     - SUB
     - A - B
   * - 3
     - AND
     - A & B
   * - 4
     - OR
     - A | B
   * - 5
     - XOR
     - A ^ B
   * - 6, 7
     - none
     - The operation writes nothing

Every operation reads the PHV as it entered the stage, so one operation never
sees another's result. R is cut to the width of the destination container DEST
(its low 8, 16 or 32 bits). BYTE_EN bit k enables the k-th least significant
byte of the destination: bit 0 alone for an 8-bit container, bits 1:0 for a
16-bit container, all four for a 32-bit container, and the other bits are
ignored. A DEST of 96 or more writes nothing. Where two operations write the
same byte, the higher-numbered one wins. Every other PHV byte leaves as it
came.

For example, to decrement the TTL held in byte 0 of 32-bit container 70 (bits
31:24), use OP SUB, SRC_A 70, SRC_B CONST with CONST 0x01000000, DEST 70 and
BYTE_EN 0b1000.

Metadata
~~~~~~~~

The bitmap leaves as ``(bitmap & ~BITMAP_CLEAR) | BITMAP_SET``, and the program
index leaves as PROG where PROG_EN is set. That is how an action pushes or pops
a header in the deparser's emit program.

Checksums
~~~~~~~~~

The stage updates no checksum. The deparser updates the IPv4 header checksums
and the UDP checksum from the fields that leave in the PHV, under the emit
program's checksum policy. An action that rewrites a field under a TCP
checksum, or under a program without the UDP update, therefore leaves that
checksum wrong.

Action words
------------

An action word is loaded through the staging registers ACT_OP0 to ACT_CMD (see
Action words in the register map). Its fields are:

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Field
     - Bits
     - Meaning
   * - OPj.OP, BYTE_EN, DEST, SRC_A, SRC_B, CONST
     - 3, 4, 7, 7, 2, 32
     - ALU operation j (see ALU operations)
   * - PROG_EN, PROG
     - 1, 4
     - Program index replacement
   * - BITMAP_SET, BITMAP_CLEAR
     - 32, 32
     - Bitmap operations
   * - SALUi.ENABLE, INDEX_SRC, COND, OPND_SRC, OPND_CONT, OUT_SEL
     - 1, 1, 3, 2, 7, 3
     - Stateful instruction i (see Stateful ALUs)
   * - SALUi.LO_TRUE, LO_FALSE, HI_TRUE, HI_FALSE, CONST
     - 4, 4, 4, 4, 32
     - Update kinds and constant of stateful instruction i
   * - VALID
     - 1
     - The word is valid in its bank

Errors and counters
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Result
   * - Error flag set
     - Leaves unchanged with its flag, no lookup, no array update, CNT_BYPASS,
       ERR_STATUS.INPUT_ERROR
   * - Gateway false
     - Leaves unchanged, no array update, CNT_BYPASS
   * - Both ways hit
     - Way A's row, CNT_HIT, ERR_STATUS.DUP_HIT
   * - Action word not valid
     - Leaves unchanged, no array update, ERR_STATUS.NO_ACTION, counted as a
       hit or a miss
   * - Container number of 96 or more
     - Reads zero as a key word, operand or source A, writes nothing as DEST
   * - Index from action data
     - Bits 8:0 only, so the array index is taken modulo 512
   * - APB access that cannot be taken
     - PSLVERR, no effect

Every PHV is counted once in CNT_IN and once in exactly one of CNT_HIT,
CNT_MISS and CNT_BYPASS. The counters are 32 bits wide and wrap.

CNT_IN, CNT_BYPASS and INPUT_ERROR record a PHV in the cycle in which it
advances out of cycle 0 of its slot (see Timing), CNT_HIT, CNT_MISS and DUP_HIT
in the cycle in which it advances out of cycle 4, and NO_ACTION in the cycle in
which it advances out of cycle 6. A read shows an event from the cycle after
that, so the counters and ERR_STATUS include a PHV by the cycle in which its
``o_phv_valid`` first rises. An ERR_STATUS bit that is written with one in the
same cycle as a new event of its kind stays set.

Timing
------

Slots
~~~~~

The stage admits work in slots. A slot carries one PHV or one register access
(see Register arrays). A slot is admitted at the end of a cycle, and the cycle
after that is its cycle 0. In every cycle in which the pipeline advances, each
slot moves from its cycle c to c + 1, and in a cycle in which it stalls, every
slot stays where it is (see Flow control). A PHV whose handshake is in cycle h
is admitted at the end of the first cycle t at or after h in which:

* the pipeline advances,
* no clear sweep runs,
* no slot is in cycle 0, so that two slots are always two cycle positions or
  more apart,
* every PHV accepted before it has been admitted, and
* the slot is not taken by a register access.

A PHV that finds the stage idle is therefore in cycle 0 in the cycle after its
handshake, and a PHV whose handshake is one cycle behind another's is in cycle
0 two cycles after the other, one cycle later than it would be alone.

Latency
~~~~~~~

A PHV is pushed into the output buffer as it advances out of cycle 8, and
``o_phv_valid`` rises for it in the next cycle, its cycle 9. A PHV that finds
the stage idle and the output ready therefore has ``o_phv_valid`` high 10
cycles after its handshake. Each cycle in which the pipeline stalls between the
PHV's handshake and that cycle delays it by one more cycle.

Flow control
~~~~~~~~~~~~

The output buffer holds two PHVs. The whole pipeline, admission included,
stalls in every cycle that begins with two PHVs in the output buffer, whether
or not one of them leaves in that cycle. A stall holds every slot where it is
and changes nothing else.

``o_phv_ready`` is driven from a register. It is high in cycle t + 1 exactly
when, in cycle t, CTRL.ENABLE was set, STATUS.CLEARING was clear and reset was
not asserted, and the input skid holds at most one PHV at the start of cycle
t + 1. A PHV occupies the skid from the cycle after its handshake to the end of
cycle 1 of its slot. Clearing CTRL.ENABLE stops the input only, and PHVs
already accepted still pass.

Throughput
~~~~~~~~~~

The stage takes one PHV every two cycles (160 million PHVs a second) with the
output ready. That is above the 148.8 million packets a second of 100GbE with
64-byte frames, so at 100GbE wire pacing a slot is free about once in every
14, and register accesses use free slots without stalling the input.

Ordering
~~~~~~~~

Slots pass every step in the order of admission, and the updates of the two
arrays are applied in slot order. An update reads the word as written by every
earlier slot, including the slot immediately before it, whatever stalls lie
between them. A register write lands after the updates of every slot before it
and before those of every slot after it. A register read returns the word after
the updates of every slot before it.

Configuration banks
-------------------

The stage has two configuration banks. Each holds KEY_SEL, MATCH_MASK,
REG_MASK, GW_MASK, GW_VALUE, DEFAULT_ACTION, DEFAULT_DATA and 16 action words
with their valid bits. STATUS.BANK names the active bank, and software writes
only the other one, the shadow bank. Reads of the bank registers return the
shadow bank.

CTRL.SWAP makes the shadow bank active at the end of the access cycle of the
write. The same write also writes CTRL.ENABLE, so write 0x3 to swap a running
stage, because a write of 0x2 swaps the banks and clears ENABLE. A PHV whose handshake is in or before that cycle uses the old bank, and
every later PHV uses the new one.

STATUS.DRAIN is set in every cycle in which a PHV of the shadow bank is in the
input skid or in cycles 0 to 8 of its slot. While it is set, a write to a bank
register or an action COMMIT ends with PSLVERR and changes nothing. Staging
register writes and READBACKs are still taken. A SWAP is taken at any time.

Match rows
----------

Each row has one valid bit for each bank, and a lookup hits only on a row that
is valid in its PHV's bank. A single row is changed in place with one COMMIT.
A change of many rows, of the action numbering, of MATCH_MASK or of KEY_SEL is
made atomic with the banks:

1. COMMIT the new rows into free rows, valid in the shadow bank only.
2. Write the shadow bank's registers and action words.
3. SWAP, then wait for STATUS.DRAIN to clear.
4. COMMIT each old row again with the valid bit of the now-shadow bank clear.

A key valid in both banks with different actions takes two rows, one in each
way. Place a key in way A at row hashA or in way B at row hashB of its masked
match key.

Row COMMIT
~~~~~~~~~~

Write the key, the action number and data, and both valid bits to ROW_KEY0 to
ROW_DATA, then ROW_CMD with the way, the row and READBACK clear. The row and
both of its valid bits are written whole in one cycle, the write cycle, at the
end of the access cycle just before the one in which ``o_pready`` is high. The
COMMIT takes two or three access cycles, because the write cycle is never a
cycle in which a lookup reads the ways.

A lookup reads both ways in the last cycle that its slot spends in cycle 3, so
in cycle 3 of its slot when the pipeline does not stall there. A lookup that
reads before the write cycle sees the old row whole, and a lookup that reads
after it sees the new row whole.

Row READBACK
~~~~~~~~~~~~

ROW_CMD with READBACK set loads ROW_KEY0 to ROW_DATA from the way's row and its
valid bits. It takes three or four access cycles and returns the row as written
by every COMMIT completed before it. It never changes what a lookup reads. The
contents of a row that was never written since power-up are undefined, because
the rows are RAM that reset keeps, but its valid bits read as zero.

Action COMMIT and READBACK
~~~~~~~~~~~~~~~~~~~~~~~~~~

ACT_CMD with READBACK clear writes the staged action word, with ACT_META.VALID
as its valid bit, into action ACTION of the shadow bank at the end of its
access cycle, and completes in one access cycle. It ends with PSLVERR while
STATUS.DRAIN is set. ACT_CMD with READBACK set loads the staging registers
from action ACTION of the shadow bank, with its valid bit in ACT_META.VALID,
in three or four access cycles.

Register arrays
---------------

Software reads and writes array words through RA_ADDR, RA_WDATA_LO,
RA_WDATA_HI and RA_CMD. The write to RA_CMD sets STATUS.RA_BUSY from the cycle
after its access cycle, and the access becomes pending then. A pending access
takes the first slot at which no PHV waits for admission, where a PHV whose
handshake is in the cycle of the slot's admission counts as waiting. Once 32
PHVs have been admitted while it was pending, it takes the next slot ahead of
any waiting PHV. The access passes the stateful ALUs in order with the PHVs (see
Ordering). It completes in cycle 8 of its slot, where a read's word is loaded
into RA_RDATA_LO and RA_RDATA_HI, and STATUS.RA_BUSY reads clear from the next
cycle.

An access completes only as its slot advances, so while the output is stalled
with PHVs in the stage, a pending access waits until the stall ends. An access
written while STATUS.CLEARING is set waits for the sweep to end. A write to
RA_ADDR, RA_WDATA_LO, RA_WDATA_HI or RA_CMD while STATUS.RA_BUSY is set ends
with PSLVERR.

Clear
-----

The clear sweep writes zero into both arrays, one word of each in every cycle,
for 512 cycles, with STATUS.CLEARING set. It starts in the first cycle after
reset, and again at the end of the access cycle of a write of CTRL.CLEAR. No
slot is admitted while it runs. CTRL.CLEAR is taken only when CTRL.ENABLE is
clear and stays clear in that write, STATUS.IDLE is set, STATUS.RA_BUSY is
clear and no sweep runs. Otherwise the write ends with PSLVERR and has no
effect at all. These conditions are taken in the setup cycle of the write.

STATUS.IDLE is set when no PHV is accepted in that cycle or is in the input
skid, in a slot or in the output buffer, and no register access is in a slot.
Note that ``o_phv_ready`` follows CTRL.ENABLE a cycle late, so a CLEAR written
right after the write that clears ENABLE is refused when a PHV is accepted in
its setup cycle. Wait for STATUS.IDLE before you write CLEAR.

Reset
-----

While ``i_rst_n`` is low, no port accepts a transfer, the PHVs in flight are
discarded, ``o_phv_ready``, ``o_phv_valid`` and ``o_pready`` are low, and
``o_pslverr`` and ``o_prdata`` are zero from the first rising edge of
``i_clk`` in reset. Reset clears CTRL (ENABLE included), both banks' registers,
the action word valid bits of both banks, the row valid bits of both banks, the
staging registers, the register access registers, the counters and ERR_STATUS,
and it selects bank 0 as active. It keeps the contents of the match rows and
of the action words, and it starts the clear sweep, which zeroes the arrays.

An APB access can be presented in the first cycle after reset ends. A PHV can
be presented then too, and it is accepted once the sweep has ended and
software has set CTRL.ENABLE.

Registers
---------

Registers are 32 bits wide. The stage decodes an access in its setup phase and
drives ``o_prdata``, ``o_pready`` and ``o_pslverr`` from registers in the
access phase. Every access completes in its first access cycle, with
``o_pready`` high, except a row COMMIT, a row READBACK and an action READBACK.
A read returns the register as it is in the setup cycle. A write takes effect
at the end of the access cycle in which ``o_pready`` is high, unless stated
otherwise.

A read or write of an address not in the map, and a write to a read-only
register, ends with PSLVERR. A read that ends with PSLVERR returns zero. A write to CTRL, ERR_STATUS or a command register
(ACT_CMD, ROW_CMD, RA_CMD) with ``i_pstrb`` other than 0xF ends with PSLVERR. In
every other register, bytes whose strobe is clear keep their value. Command
registers and CTRL.SWAP and CTRL.CLEAR read as zero. Fields not listed read as
zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x474D0001
     - Block code 0x474D in 31:16, version in 15:0
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] SWAP (write 1), [2] CLEAR (write 1)
   * - 0x008
     - STATUS
     - RO
     - 0xC
     - [0] BANK, [1] DRAIN, [2] CLEARING, [3] IDLE, [4] RA_BUSY
   * - 0x00C
     - ERR_STATUS
     - W1C
     - 0
     - [0] DUP_HIT, [1] NO_ACTION, [2] INPUT_ERROR
   * - 0x010
     - CNT_IN
     - RO
     - 0
     - PHVs admitted
   * - 0x014
     - CNT_HIT
     - RO
     - 0
     - PHVs that hit
   * - 0x018
     - CNT_MISS
     - RO
     - 0
     - PHVs that missed
   * - 0x01C
     - CNT_BYPASS
     - RO
     - 0
     - PHVs that bypassed
   * - 0x040
     - KEY_SEL
     - RW, bank
     - 0
     - [6:0] WORD0, [14:8] WORD1, [22:16] WORD2, [30:24] WORD3
   * - 0x044
     - GW_MASK
     - RW, bank
     - 0
     - Gateway mask
   * - 0x048
     - GW_VALUE
     - RW, bank
     - 0
     - Gateway value
   * - 0x04C
     - DEFAULT_ACTION
     - RW, bank
     - 0
     - [3:0] action number on a miss
   * - 0x050
     - DEFAULT_DATA
     - RW, bank
     - 0
     - Action data on a miss
   * - 0x060 + 4w
     - MATCH_MASKw
     - RW, bank
     - 0
     - Match mask of key word w (w = 0 to 3)
   * - 0x070 + 4w
     - REG_MASKw
     - RW, bank
     - 0
     - Register mask of key word w (w = 0 to 3)
   * - 0x100 + 8j
     - ACT_OPj
     - RW
     - 0
     - [2:0] OP, [7:4] BYTE_EN, [14:8] DEST, [22:16] SRC_A, [25:24] SRC_B
       (j = 0 to 3)
   * - 0x104 + 8j
     - ACT_CONSTj
     - RW
     - 0
     - CONST of operation j
   * - 0x120
     - ACT_META
     - RW
     - 0
     - [0] PROG_EN, [7:4] PROG, [31] VALID
   * - 0x124
     - ACT_SET
     - RW
     - 0
     - BITMAP_SET
   * - 0x128
     - ACT_CLEAR
     - RW
     - 0
     - BITMAP_CLEAR
   * - 0x140 + 16i
     - ACT_SALUi_CTRL
     - RW
     - 0
     - [0] ENABLE, [1] INDEX_SRC, [6:4] COND, [9:8] OPND_SRC, [22:16]
       OPND_CONT, [26:24] OUT_SEL (i = 0 or 1)
   * - 0x144 + 16i
     - ACT_SALUi_UPDATE
     - RW
     - 0
     - [3:0] LO_TRUE, [7:4] LO_FALSE, [11:8] HI_TRUE, [15:12] HI_FALSE
   * - 0x148 + 16i
     - ACT_SALUi_CONST
     - RW
     - 0
     - CONST of stateful instruction i
   * - 0x160
     - ACT_CMD
     - WO
     - 0
     - [3:0] ACTION, [16] READBACK
   * - 0x200 + 4w
     - ROW_KEYw
     - RW
     - 0
     - Key word w of the row (w = 0 to 3)
   * - 0x210
     - ROW_ACTION
     - RW
     - 0
     - [3:0] ACTION, [8] VALID0, [9] VALID1 (valid in bank 0 and bank 1)
   * - 0x214
     - ROW_DATA
     - RW
     - 0
     - Action data
   * - 0x218
     - ROW_CMD
     - WO
     - 0
     - [7:0] ROW, [8] WAY (0 for A, 1 for B), [16] READBACK
   * - 0x300
     - RA_ADDR
     - RW
     - 0
     - [8:0] INDEX, [16] ARRAY
   * - 0x304
     - RA_WDATA_LO
     - RW
     - 0
     - lo half to write
   * - 0x308
     - RA_WDATA_HI
     - RW
     - 0
     - hi half to write
   * - 0x30C
     - RA_RDATA_LO
     - RO
     - 0
     - lo half of the last read
   * - 0x310
     - RA_RDATA_HI
     - RO
     - 0
     - hi half of the last read
   * - 0x314
     - RA_CMD
     - WO
     - 0
     - [0] WRITE (1 to write the word, 0 to read it)

STATUS reads 0xC in the first cycle after reset (bank 0, CLEARING and IDLE)
and 0x8 once the sweep has ended with nothing in flight.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Target
   * - Clock
     - 3.125 ns at the slow corner, with 80 ps of uncertainty
   * - Latency
     - Fixed, at most 12 cycles from the PHV handshake to ``o_phv_valid`` for a
       PHV that finds the stage idle
   * - Throughput
     - One PHV every two cycles, and no input stall at 100GbE wire pacing for
       frames of 64 to 9,216 bytes while register accesses run
   * - Tables
     - 2 ways of 256 rows, 2 banks of 16 action words, 2 arrays of 512 words
       of 64 bits
   * - Cell area from ``make synth BLOCK=ma``, RAM tiles included
     - Under 24,000 um2

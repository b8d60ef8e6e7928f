Dividers
========

The integer divider in dgf_intex and the FP divide and square-root unit in
dgf_fpu are radix-16 SRT dividers. Each cycle runs two overlapped radix-4
steps on a carry-save residual. A digit from -2 to 2 is chosen from eight
leading bits of the residual and four bits of the divisor below its leading
one, so no step waits for a carry-propagate add. While the first digit of a
cycle is chosen, the second is chosen for each of the five possible first
digits, and the first digit then picks one of them. Quotient and root digits
are converted on the fly into the value and the value less one unit, so the
final correction of a negative residual is a select.

Each divider takes one operation at a time and holds its pipe busy until the
result is written. Results return on a shared write port: the integer
divider's on the integer port shared with the multiplier and FP1, and the FP
divider's through FP1's rounding stage.

Integer divide
--------------

The operands are sign- or zero-extended to 64 bits (the W forms from bit 31)
and replaced by their magnitudes. Both magnitudes are then normalized, and
the number of steps follows from the quotient length
*q* = *n*\ :sub:`a` - *n*\ :sub:`b` + 1, where *n* is the count of
significant bits of a magnitude. Each cycle's two digits enter the
quotient and the quotient less one in the next cycle, so the digit choice
never drives the quotient registers. The cycle after the last step takes
the last two digits, corrects a negative residual and applies the signs,
with no carry-propagate add after the residual's own. It also forms the
quotient less two, so a negative quotient is the complement of the quotient
less one, or less two where the residual was negative. A remainder that
takes a negative dividend's sign is summed less one and complemented, which
gives its negative. The next cycle shifts the remainder back by the divisor's
normalization. Division by zero and the overflow case of the most negative
dividend divided by -1 give the results that the M extension specifies.

.. list-table:: Integer divide latency, from EX to the write, with the write
   slot granted at the first request
   :header-rows: 1
   :widths: 50 50

   * - Operation
     - Cycles
   * - DIV, DIVU, REM, REMU with *n*\ :sub:`a` ≥ *n*\ :sub:`b`
     - max(9, 6 + floor(*q* / 4)), at most 22
   * - DIVW, DIVUW, REMW, REMUW with *n*\ :sub:`a` ≥ *n*\ :sub:`b`
     - max(9, 6 + floor(*q* / 4)), at most 14
   * - Any divide with *n*\ :sub:`a` < *n*\ :sub:`b`, or by zero
     - 9

FP divide and square root
-------------------------

Subnormal operands are normalized first. A dividend significand below the
divisor's is halved rather than quartered into the first residual, so every
quotient lies in [1/4, 1/2) and needs no shift after the last step. The
square root takes the operand scaled into [1/4, 1) by the parity of its
exponent. Its first digit is taken from the operand's six leading bits,
because the digit table needs a partial root within a quarter of the result;
later digits use the partial root in place of the divisor. The sign of the
final residual chooses between the result and the result less one unit, and
a nonzero corrected residual sets the sticky bit. The shared rounding stage
then applies the rounding mode and sets the flags as IEEE 754 specifies for
every operand, including NaNs, infinities, zeros and subnormals.

.. list-table:: FP divide and square-root latency, from EX to the write,
   with the write slot granted at the first request
   :header-rows: 1
   :widths: 50 25 25

   * - Operation
     - Steps
     - Cycles
   * - FDIV.S, FSQRT.S
     - 14
     - 15
   * - FDIV.D, FSQRT.D
     - 28
     - 22
   * - A NaN, infinite or zero operand, or a negative square-root operand
     - none
     - 8

Write-port reservation
----------------------

A divider asks for its write slot six cycles before it can write and holds
its request until the issue unit grants it. The issue unit reserves the slot
so that no fixed-latency operation writes the same port in that cycle. After
a grant the divider writes exactly six cycles later, unless a flush or a
mispredicted branch that it depends on kills it first. A divider that is not
granted keeps its result and asks again in the next cycle, so a late grant
only delays the write.

Because every slot of the shared integer port is reserved, at most one writer
drives it in a cycle. The multiplier and the integer divider give zero data
outside their write cycles and FP1's integer result is gated by its valid, so
the port's data is the OR of the three and needs no select.

.. list-table:: Divider slot signals of ``dgf_wakeup_if``
   :header-rows: 1
   :widths: 30 15 55

   * - Signal
     - Direction
     - Meaning
   * - ``int_div_request``, ``fp_div_request``
     - to issue
     - The divider will have its result within six cycles.
   * - ``int_div_pdst``, ``fp_div_pdst``
     - to issue
     - Destination register of the operation that asks.
   * - ``int_div_grant``, ``fp_div_grant``
     - from issue
     - The slot six cycles ahead is reserved.

Issue queue writes
------------------

Dispatch writes at most two micro-ops into a queue in one cycle, on write
ports 0 and 1, and port 1 is used only together with port 0. The entries of
a queue are split into two banks, the even entries and the odd entries. Each
port writes one bank, and a bank takes at most one micro-op a cycle, so an
entry needs no multiplexer between the two ports. The queue picks the lowest
free entry of each bank. Port 0 writes the even bank unless the odd bank had
more free entries at the end of the cycle before, in which case the ports
trade banks. A lone write therefore goes to the bank with more room.

Two writes need a free entry in each bank, so a queue whose free entries
all lie in one bank reports one free entry to dispatch and takes one
micro-op a cycle.

The write valids arrive late in the cycle. The lowest free entry of each bank
therefore takes the source state, branch mask and age order of its port's
micro-op in every cycle, whether or not the port writes, and only the entry's
valid bit and its payload wait for the write valid. The state of a free entry
is never read. The occupancy of the next cycle is worked out for each of the
four pairs of bank writes, and the write valids pick one of the four.

A STA reads only its base and a STD only its data, so the ST queue keeps
that one source in the place of the first source and compares only it with
the wakeups and cancels. The STD's source is moved back to the second place
on the way out.

.. list-table:: Occupancy reported to dispatch, registered at the end of
   each cycle
   :header-rows: 1
   :widths: 40 30 30

   * - Free entries
     - ``used``
     - ``free``
   * - In both banks
     - valid entries
     - free entries
   * - In one bank alone
     - valid entries
     - 1
   * - None
     - depth
     - 0

Issue select
------------

Each queue selects in IS among its ready entries. An entry is ready when it
holds a micro-op that is not already selected, every source it reads is
ready, and its pipe can take it in that cycle (a free divider or write slot,
and for a CSR access or sfence.vma, the ROB head). ALU-BR selects nothing
in the cycle after it selects a CSR access. Every queue except ALU-BR
selects its oldest ready entry, in dispatch order.

ALU-BR ranks its ready entries in three classes and selects the oldest ready
entry of the first class that has one:

1. Urgent entries: the micro-op of the macro-op at the ROB head, and every
   micro-op that has been passed over four times.
2. Branches: conditional branches, jal, jalr, and the fused auipc and jalr
   and compare and branch pairs.
3. Every other micro-op.

A branch is thus selected before any ready micro-op of the third class, older
or younger, because a late branch resolution costs the whole front end. An
entry is passed over in a cycle in which it is ready, it is in the third
class, and a branch is selected. Each entry counts these cycles from the
cycle it is written, whether or not they are consecutive, and the count is
kept when the micro-op is cancelled and replays. The count stops at four.

A micro-op of the third class is therefore passed over by branches at most
four times. After the fourth time it is selected in the next cycle in which
it is ready, unless an older urgent entry is ready in that cycle. The
micro-op at the ROB head is never passed over by a branch.

Issue queue kills
-----------------

An issue queue entry holds its micro-op from dispatch until the micro-op
leaves RF2. A flush empties every queue. A mispredicted branch removes every
entry whose branch mask has the branch's tag set, and a correctly predicted
branch clears its tag from every mask.

A micro-op written in the cycle of a mispredict is checked against its own
branch mask on the write port. It is not written when the mispredicted tag is
set in that mask, and the occupancy reported to dispatch in the next cycle
does not count it. The mask held in the free slot it would use is never used
for this check.

In the core this case does not arise. Every micro-op in dispatch is younger
than a branch that has reached WB, so it carries that branch's tag, and
dispatch drops every micro-op in a mispredict cycle. The check keeps the queue
correct if dispatch is changed to write in that cycle.

.. list-table:: Unit tests of the issue queue kill
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``issue_queue_kill``
     - Two micro-ops are written in the mispredict cycle into slots whose last
       occupants had the opposite masks. The one under the branch must never
       be selected, and the other must be selected once.

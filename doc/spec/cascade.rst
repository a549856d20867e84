Cascade
=======

``lbf_cascade`` sits between the beam adder trees and the framer. It adds a partner chip's
four partial sums to ours, so two chips of ``NUM_CHANNELS`` channels each form one beam of
twice as many channels. Our sums always pass through a delay of fixed length, and the
partner's sums wait in a FIFO until ours leave the delay. A late or missing partner
therefore never moves a line's timing, and a partner sample is added only to the sample
of ours with the same tag and the same index.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``tb_i``
     - in
     - time base
   * - ``desc_i[NUM_SLOTS]``
     - in
     - descriptors, read by the slot of our sample and of an admitted line
   * - ``admit_valid_i``, ``admit_slot_i``
     - in
     - one-cycle pulse for every admitted line, with its slot
   * - ``cas_k_i``, ``cas_enable_i``
     - in
     - latency K and partner enable from the ``CASCADE`` register
   * - ``bf_valid_i``, ``bf_tag_i``, ``bf_sum_i``
     - in
     - our beam sums, one sample per period
   * - ``cas_valid_i``, ``cas_first_i``, ``cas_tag_i``, ``cas_sum_i``
     - in
     - partner samples
   * - ``out_valid_o``, ``out_tag_o``, ``out_sum_o``
     - out
     - sums to the framer, one sample per period
   * - ``cas_valid_o``, ``cas_first_o``, ``cas_tag_o``, ``cas_sum_o``
     - out
     - our own sums with our tag, to a partner
   * - ``status_valid_o``, ``status_slot_o``, ``status_o``
     - out
     - cascade bits of a line's status (late, mismatch, overflow), one pulse per line
   * - ``late_event_o``, ``mismatch_event_o``, ``stale_event_o``, ``overflow_event_o``
     - out
     - one-cycle pulses that step ``CAS_LATE``, ``CAS_MISMATCH``, ``CAS_STALE`` and
       ``CAS_OVERFLOW``

Timing
------

Cycles are counted in our own time base, in which period P has a first cycle (the tick)
and a second cycle. For sample n of a line fired in period F with latency L:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - our sum leaves the adder trees (``bf_valid_i``)
     - first cycle of F + L + n
   * - our sum leaves on ``cas_*_o``
     - second cycle of F + L + n
   * - last cycle in which the partner sample may arrive at ``cas_*_i``
     - second cycle of F + L + K + n
   * - our sum and the partner sample are added (the evaluation of sample n)
     - second cycle of F + L + K + n + 1
   * - the result enters the framer (``out_valid_o``)
     - first cycle of F + L + K + n + 2

Our sums therefore reach the framer CAS_LEAD + K periods after they leave the adder
trees, with CAS_LEAD = 2. The fixed part holds the partner input register and the adder.
A partner built like us and wired to our inputs with a delay of d periods delivers its
sample n in the second cycle of F + L + n + d, which is on time for every d from 0 to K.
The delay does not depend on the enable bit, and the back-end block grid of the
specification includes it.

A partner sample that arrives in cycle c is registered in cycle c + 1 and written to the
FIFO at the end of cycle c + 1, so it is in the FIFO from cycle c + 2 on. It is on time for
our sample n when c + 2 is at most the evaluation cycle of n.

Partner lines
-------------

A partner line begins with a sample that has ``cas_first_i`` high. Its tag (line index in
7:0, generation bits 3:0 in 11:8) is read with that sample only, and ``cas_tag_i`` is
ignored on the others. The index of a partner sample is counted in periods, not in
samples: it is the number of tick cycles after the cycle of the line's first sample, up to
and including the cycle of this sample. A partner that skips a sample therefore leaves a
gap in the indices, and its next sample is never added to the wrong sample of ours. The
index saturates at 16,383, which matches no sample. Samples received before the first
``cas_first_i`` after reset or enable are discarded without a count.

We keep a record of each of our last four admitted lines: its tag (line index and
generation bits 3:0 of its descriptor), its sample count N and its cascade state. A line
is a record from E9 of its fire (the cycle after its ``admit_valid_i`` pulse), so a
partner's first sample registered in E8 or earlier is not matched to it. A line is started
once sample 0 has been evaluated and ended once sample N - 1 has. At most one line is
admitted and not started at any time, because PRI_MIN exceeds L_MAX + CAS_LEAD +
CAS_K_MAX. A self-test line takes one of the four records but never matches.

When the first sample of a partner line is registered, its tag is compared with the
records, each in its state at the start of that cycle, and the first rule that applies
decides:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Records with the same tag
     - Outcome
   * - a line that is not started and has no partner line yet
     - The partner line is bound to that line and its samples go to the FIFO.
   * - a line that already has a partner line
     - Older tag. The partner line is discarded and ``CAS_STALE`` counts it.
   * - only started lines without a partner line
     - Late partner. The partner line is discarded without a count, because its line
       has already failed for the missing partner sample.
   * - none
     - Mismatch (another generation, or a line index we do not have). The partner line
       is discarded and ``CAS_MISMATCH`` counts it. The line that is admitted and not
       started, if there is one and it has no partner line, is flagged mismatch.

A sample of a bound partner line, the first included, is written to the FIFO when its
line is still open (not ended, not failed and not cut) and its index is below the line's
N. Other samples are discarded without a count.

FIFO
----

The FIFO holds CAS_FIFO_DEPTH = 64 partner samples, each with its 24-bit sums, its index
and the record of its line. A partner built like us at delay d (sample n in the second
cycle of F + L + n + d) finds min(n, K - d) samples in the FIFO when its sample n is
written. It fills the FIFO only for d <= K - 64, that is when it runs 64 - K periods or
more ahead of the zero-delay timing, and then sample 64 is the first one discarded.

A sample that is to be written while the FIFO holds 64 samples at the start of the cycle
cuts its partner line. That sample and every later sample of the line are discarded,
``CAS_OVERFLOW`` counts the line once and the line is flagged overflow. The samples
already in the FIFO are still added. Our stream never waits for the FIFO.

The FIFO sends a sample out in two ways. At an evaluation it gives up its oldest sample
when that sample is added. In every other cycle it drops its oldest sample when that
sample's line has ended or failed, at most one per cycle.

Evaluation
----------

In the evaluation cycle of our sample n of a line with partner enabled, not of the
self-test bank:

#. If the line has failed, the partner contribution is zero.
#. Otherwise, if the oldest sample in the FIFO belongs to this line and has index n, it is
   added and leaves the FIFO.
#. Otherwise the partner sample is missing. The line fails and takes a zero partner
   contribution from sample n to its end. If the line is flagged neither mismatch nor
   overflow, it is flagged late and ``CAS_LATE`` counts it. Samples of its partner line
   that are still in the FIFO or arrive later are discarded.

For each beam b the sum to the framer is

    out[b] = clamp(ours[b] + partner[b], -2^23, 2^23 - 1),

with both terms signed 24-bit and a zero partner term when there is no partner
contribution. Each chip rounds its own channel sum to 24 bits first (see the beam sum
section), so two chips give the sum of two rounded partial sums, not the rounding of one
sum over all channels. With the enable bit low, or for a self-test line, out[b] = ours[b] and no
flag is set. The tag of the output is our tag, unchanged.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 24 16 30

   * - Case
     - Counter
     - Trailer bit
     - Effect on our line
   * - partner sample missing at evaluation (late partner, gap, stopped partner)
     - ``CAS_LATE``, per line
     - 2
     - zero partner contribution from that sample on
   * - partner line with an unknown tag
     - ``CAS_MISMATCH``, per partner line
     - 4, on the waiting line
     - its partner sample is missing later, counted by this row only
   * - partner line with the tag of a line that has a partner line
     - ``CAS_STALE``, per partner line
     - none
     - none
   * - sample that finds the FIFO full
     - ``CAS_OVERFLOW``, per partner line
     - 5
     - samples already in the FIFO are added, zero from the first missing one

Every count also raises interrupt bit 9 (``CASCADE``). The counters saturate and clear on
a write like the other counters. The three trailer bits of a line are sent to its
descriptor status one cycle after the evaluation of its last sample. A line that is
flagged mismatch or overflow and later misses a sample sets no late bit and no
``CAS_LATE`` count. A line whose partner line is cut in the same cycle as it misses a
sample sets both bits 2 and 5. Later lines are not affected by any of these cases.

Register
--------

``CASCADE`` holds K in bits 5:0 and the enable in bit 8. A write is refused with PSLVERR
and changes nothing when, in its first access cycle, a descriptor slot is valid or a fire
is evaluated, or when the K it would leave is above CAS_K_MAX = 32. A line admitted from a
fire in either access cycle of an accepted write runs with the new value. A write honours
``pstrb_i`` per byte.

With the enable low the partner inputs are not registered, the FIFO is emptied and nothing
is counted or flagged. The delay is still K + CAS_LEAD periods, so the enable never moves
a line.

``cas_*_o``
-----------

``cas_valid_o`` is high in the second cycle of F + L + n for every sample of ours, with
``cas_first_o`` high for sample 0. ``cas_tag_o`` carries the line index and generation
bits 3:0 of the line and ``cas_sum_o`` our own four sums, before the delay and without the
partner's. Both hold their value until the next sample. A line of the self-test bank is not
sent, so ``cas_valid_o`` stays low for it. The outputs do not depend on the enable bit.

Reset
-----

Reset empties the delay and the FIFO, clears the records, the partner line in progress
and the input register, and sets ``cas_valid_o`` low. While the block is in reset and in
the two cycles after (the reset synchronizer), no partner sample is registered. After
reset the enable is low, so the partner inputs stay ignored until the host sets it.

Implementation notes
--------------------

* The delay line is a ring of CAS_K_MAX + 2 = 34 words of 113 bits (sums and tag) behind
  ``lbf_sram_2p``. Its 3,842 bits are below the wrapper's macro threshold, so it is built
  from flops, and a write and a read never meet on one word. The valid bits run in a
  33-stage shift register with reset, tapped at K.
* The FIFO is 64 words of 112 bits behind ``lbf_sram_2p``, which maps it to three 64x32
  and one 64x22 two-port macros. No two-port macro is wider than 32 bits, so four is the
  fewest, and of the four-macro tilings this one has the least area, 0.197 mm^2 against
  0.210 mm^2 for four 64x32 macros and 0.346 mm^2 for three 256x32 and one 256x16 macros,
  of which the FIFO would use only 64 rows.
* In every cycle in which the word at the next read pointer is already stored, the RAM
  reads it, so the oldest word is in the read register when it is compared. A word written
  into an empty FIFO cannot be read back in the next cycle, so it is also loaded into a
  112-bit bypass register, which serves as the oldest word in that cycle, and the RAM read
  is skipped. A read and a write therefore never meet on one word. The records are flops.
* The FIFO carries assertions for overflow and underflow, for an add only on a match of
  tag and index, and for the fixed latency of K + CAS_LEAD periods from ``bf_valid_i`` to
  ``out_valid_o``.

Formal proofs
-------------

Two SymbiYosys proofs in ``dv/unit/cascade/formal/`` cover the partner FIFO, both by
k-induction.

``cascade_fifo.sby`` drives ``lbf_cascade_fifo`` at 4 words of 8 bits and at the product
size of 64 words of 112 bits, with free pushes, pops and clears under the contract that
``lbf_cascade`` keeps (no push when full, no pop when empty, no access during a clear).
One word, pushed at a free time, is marked with a value no other word carries, and the RAM
is replaced by a model that keeps only the address of the marked word. The proof shows
that the count always equals the pushes minus the pops and is at most the depth, that the
marked word is the head exactly when every word pushed before it has been popped, and
that it is never the head at any other time, including the bypass case of a push into an
empty FIFO. A clear removes every word. So words leave in order, each once.

``cascade.sby`` drives ``lbf_cascade`` with every input free and shows the contract: a
push only with room and only for a line that is still open, a pop only of a present
head and only when that head is added or its line has ended or failed, no access with the
enable low, and an add only when the head belongs to the current line and has the index
of our sample. These are exactly the discards of the FIFO section, so a partner sample
that was pushed is either added to its own sample of ours or dropped because its line is
over. The same properties are concurrent assertions in the simulations. The proof does
not cover the matching of tags to records or the fixed latency, which the cascade tests
check.

Each proof also runs on a copy of the RTL with one deliberate test bug of
``dv/formal_bugs.tsv`` and must fail there. In p6 the read ahead of the FIFO ignores a
pop, so the popped word is the head again, and the ``depth4`` task fails at step 3. In p7
the cascade pops the FIFO while it is empty, and ``cascade.sby`` fails at step 1.

Output packer
=============

``lbf_packer`` turns the I/Q stream of the back end into one AXI4-Stream packet per line.
Every beat goes through an output FIFO of 256 beats, so the sink can stall without
stopping the back end. When the FIFO cannot absorb a stall, the packer drops the line that
is being written and keeps the following lines intact.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``desc_i[NUM_SLOTS]``
     - in
     - descriptors, read by the slot of the sample being packed
   * - ``status_i[NUM_SLOTS]``
     - in
     - front-end line status, read when the trailer is written
   * - ``iq_valid_i``, ``iq_tag_i``, ``iq_i``, ``iq_sat_i``
     - in
     - one output sample of the back end, with the saturation flag of that sample
   * - ``refuse_drop_i``
     - in
     - one-cycle pulse for every fire that the sequencer dropped
   * - ``line_done_valid_o``, ``line_done_slot_o``
     - out
     - one-cycle pulse when a line is finished, with its slot
   * - ``overrun_drop_o``
     - out
     - one-cycle pulse for every line cut or removed by an overrun
   * - ``idle_o``
     - out
     - no line is open, the FIFO is empty and no beat is on the bus
   * - ``sig_valid_o``, ``sig_data_o``
     - out
     - one beat of a self-test line, for the signature
   * - ``m_axis_*``
     - out, in
     - AXI4-Stream master

Packets
-------

A line opens with its first sample (``iq_tag_i.first``) and its beats are written in this
order:

* header beat 0 and header beat 1, written before the payload of sample 0;
* two payload beats per sample, beams 0 and 1 first;
* the trailer, written after the payload of the last sample (``iq_tag_i.last``).

The field layout is the one of the packet format in :doc:`../interface`. The header fields
come from ``desc_i[slot]``: M = N >> decimation code, the decimation code, 3 for the beam
count, F, N, D and P = ``partitions_m1`` + 1. The dropped count is described below.

The trailer takes ``trk_fault``, the three cascade bits and ``masked_taps`` from
``status_i[slot]`` in its write cycle. Its saturation bit is the OR of ``iq_sat_i`` over
every sample of the line that arrived before the trailer is written. The dropped bit is
set only in a trailer written after an overrun.

``TUSER`` is high on header beat 0 and ``TLAST`` on the trailer. Both are stored with the
beat in the FIFO.

Write timing
~~~~~~~~~~~~

A sample that arrives in cycle c has its beats written in cycles c + 1, c + 2 and so on,
one beat per cycle. The back end delivers at most one sample every four cycles (decimation
2 at one sample per two cycles) and at least four cycles lie between the last sample of a
line and the first sample of the next, so the four beats of a first sample and the three
beats of a last sample are always written before the next sample arrives.

FIFO and bus
------------

The FIFO is a 256 x 66 two-port RAM (data, ``TLAST`` and ``TUSER``) with one write and one
read per cycle. The RAM read register drives ``m_axis_tdata_o``, ``m_axis_tlast_o`` and
``m_axis_tuser_o`` directly, so a beat is read from the FIFO in the cycle before it is
offered on the bus and no beat waits between the FIFO and the bus.

A beat is read in a cycle when all of these hold:

* the FIFO is not empty at the start of the cycle;
* the bus is free (``m_axis_tvalid_o`` low, or high with ``m_axis_tready_i`` high);
* no overrun is handled in the cycle.

``m_axis_tvalid_o`` is high in the cycle after a read and stays high, with stable data,
until the beat is taken. It is low in reset. A beat written in cycle c can be read in
cycle c + 1 and offered in cycle c + 2.

A beat is called offered once it has been read from the FIFO. An offered beat is never
removed.

Output overrun
--------------

A beat finds the FIFO full when the FIFO holds 256 beats at the start of its write cycle.
A read in the same cycle does not help, and the read is held off in that cycle instead.
The first beat of a line that finds the FIFO full starts the overrun of that line. The beat
is not written, the other beats of the same sample are discarded and every later sample
of the line is discarded. ``overrun_drop_o`` pulses in the cycle after the overrun.

The header beat 0 of the line has been offered when more beats of the line have been
written than the FIFO holds. Then:

* **Header not offered.** The write pointer moves back to the line's header beat 0. The
  line leaves no trace on the bus and is counted in the dropped count. This includes a
  line whose header beat 0 itself found the FIFO full.
* **Header offered.** The write pointer moves back to the end of the header, or to the
  read pointer if more than two beats of the line have been offered. In the next cycle a
  trailer with the dropped bit set is written. It always finds room, because every beat
  before the line's header has left the FIFO.

An example is a sink that stops just before a line begins while the FIFO is empty. Header
beat 0 is read at once and stays on the bus. The FIFO then fills behind it with header
beat 1 and payload. When the 258th beat of the line finds it full (one beat on the bus and
256 in the FIFO), the write pointer moves back to just after header beat 1 and the dropped
trailer follows, so the bus later carries a three-beat packet and never a lone header
beat.

After an overrun the FIFO holds only beats of earlier packets and, for a kept header, at
most two beats of the cut line before its trailer. The next line therefore starts with a
fresh header as soon as the sink takes those beats.

Dropped count
-------------

The packer keeps the number of lines dropped since the previous packet, a 16-bit count
that saturates at 65,535.

* Every ``refuse_drop_i`` pulse adds one.
* Every line removed without trace adds one, plus the count its own removed header
  carried, so that count is not lost.
* Writing header beat 0 reports the count in bits 63:48 and clears it. A pulse in the same
  cycle is not reported and leaves the count at one.

Line end
--------

``line_done_valid_o`` pulses once per line, in the cycle after the event that finishes
it, and never before the line's last sample has arrived, so the sequencer can free the slot
then.

.. list-table::
   :header-rows: 1

   * - Line
     - Finished by
   * - complete
     - the trailer write
   * - cut, header kept
     - the dropped trailer write or the arrival of the last sample, whichever is later
   * - removed without trace
     - the overrun or the arrival of the last sample, whichever is later

A line is open from its first sample until this pulse. ``idle_o`` is high when no line is
open, the FIFO is empty and ``m_axis_tvalid_o`` is low.

Self-test line
--------------

A line of bank ``BANK_SELFTEST`` is packed like any line, one beat per cycle in the same
order, but its beats go to ``sig_valid_o`` and ``sig_data_o`` instead of the FIFO. Header
beat 0 carries 0 in the dropped-count field and header beat 1 carries 0 in the fire-period
field. The dropped count is neither reported nor cleared by such a line, and the line can
never overrun. It finishes with its trailer like a complete line.

Reset
-----

Reset empties the FIFO, clears the bus register, closes any open line without a pulse and
clears the dropped count. A line whose samples continue after reset is not packed until the
next first sample.

Checks in the RTL
-----------------

The module asserts that the FIFO never overflows or underflows, that a sample never
arrives while beats of the previous sample are still waiting, and that the AXI4-Stream
beat stays valid and stable until taken.

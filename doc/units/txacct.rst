================
Byte accounting
================

``vg_txacct`` counts the bytes of each QP's transmit completions toward the class ``b_bytes``
(B) and sends a byte event (QPN, epoch) to the event pipeline each time a count reaches B. It
takes one completion per cycle, including back-to-back completions of one QP.


Tables
======

Two per-QP tables are kept apart so that each has one writer:

.. list-table::
   :header-rows: 1

   * - table
     - bits
     - written by
     - contents
   * - count
     - 30
     - the completion pipeline
     - bytes toward B (26) and the epoch the count was kept under (4)
   * - epoch
     - 8
     - epoch writes from the event pipeline
     - created, class, current epoch

The event pipeline writes the epoch entry on create, destroy and every applied CNP, and the
write goes into the epoch table in the cycle it is accepted. It never touches the count table,
so an epoch write never takes a completion slot. A count is restarted lazily instead: a
completion that finds the count's epoch different from the QP's current epoch starts from zero.

After reset both tables are swept to zero at one entry per cycle (``num_qp`` cycles). Epoch
writes wait until the sweep ends (``epoch_ready_o`` is low), and completions during the sweep
see their QP as not created.


Completion pipeline
===================

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - accept; check the QPN range; read the count and epoch entries; note an epoch write
       for the same QP accepted in the same cycle
   * - 1
     - table read in flight
   * - 2
     - take the epoch (the noted write, else the table) and the count (the newest of the last
       three count writes to this QP, else the table); drop if out of range or not created;
       restart the count if the epochs differ; add the bytes; compare with B
   * - 3
     - write the count, push the byte event, pulse the statistics and drop outputs

In cycle 2 we compute ``sum = count + bytes`` and ``over = sum - B`` in parallel. If ``over`` is
not negative, a byte event with the current epoch is sent and ``over`` is kept, otherwise
``sum`` is kept. For example, with B = 4,194,304 and a count of 4,193,000, a 4,096-byte
completion sends an event and leaves 2,792.

A completion can carry up to 65,535 bytes and B can be as low as 64, so one completion may pass
B several times. It still sends one event and keeps ``count - B``, and the next completions send
the rest, one each. The kept count saturates at 2^26 - 1, which only a commit that lowers B can
reach.

.. list-table:: Table operations per completion
   :header-rows: 1

   * - table
     - reads
     - writes
   * - count
     - 1
     - 1 (none if dropped)
   * - epoch
     - 1
     - 0

Each epoch write is one write of the epoch table and nothing else. At line rate with 64-byte
payloads (0.93 completions per cycle) and a CNP per QP every 50 us on 8,192 QPs (0.49 epoch
writes per cycle), each table stays within one read and one write per cycle.


Flow control
============

Byte events go into a FIFO of ``side_fifo_depth`` entries toward the event pipeline. A
completion is accepted only if the FIFO has room for it and for every completion still in the
pipeline, so a byte event is never dropped. ``cpl_ready_o`` is low only when that room is
missing. At full size that needs 13 byte events waiting for the event pipeline, so with the
event pipeline taking them it stays high. ``epoch_ready_o`` is high from the end of the reset
sweep.

The statistics outputs ``stat_compl_o`` (amount 1) and ``stat_compl_bytes_o`` (amount = bytes)
pulse for every completion of a created QP, by the QP's class. ``drop_bad_qpn_o`` and
``drop_not_created_o`` pulse for each dropped completion. All of them come in cycle 3.


Hazards
=======

.. list-table::
   :header-rows: 1

   * - case
     - resolution
   * - completions of one QP on consecutive cycles
     - cycle 2 forwards the three count writes the table read missed
   * - a completion and an epoch write for the same QP in one cycle
     - the epoch write is applied first: the completion uses the new epoch, class and
       created bit
   * - an epoch write while a completion of the QP is in cycles 1 to 3
     - the completion was accepted first and counts under the old epoch; the next completion
       sees the new epoch and restarts the count
   * - a byte event waits in the FIFO while a CNP moves the epoch
     - the event pipeline discards it as stale
   * - 16 epoch writes with no completion in between
     - the 4-bit epoch is back to the value the count was kept under, so the count is not
       restarted; bytes from 16 epochs ago count toward the next event

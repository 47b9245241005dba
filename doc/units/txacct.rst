================
Byte accounting
================

``vg_txacct`` counts the bytes of each QP's transmit completions toward the class ``b_bytes``
(B) and sends a byte event (QPN, epoch) to the event pipeline each time a count reaches B. It
takes one completion per cycle, including back-to-back completions of one QP.


Tables
======

Five per-QP tables are kept apart so that each has one writer and one reader:

.. list-table::
   :header-rows: 1

   * - table
     - bits
     - written by
     - read by
     - contents
   * - count
     - 27
     - completions
     - completions
     - bytes toward B (26) and the restart tag the count was kept under
   * - kept tag
     - 1
     - completions, with the count
     - epoch writes
     - a copy of the count's tag
   * - class
     - 4
     - epoch writes
     - completions
     - created and class
   * - epoch
     - 8
     - epoch writes
     - completions
     - current epoch
   * - tag
     - 1
     - epoch writes
     - completions
     - the QP's restart tag

The event pipeline sends an epoch write on create, destroy and every applied CNP. It goes into
the class and epoch tables in the cycle it is accepted and never touches the count table, so an
epoch write never takes a completion slot. The count is restarted lazily instead, through the
tag. A completion keeps its count under the QP's tag, and a completion that finds the tags
different starts from zero. An epoch write reads the kept tag and writes its complement as the
QP's tag, so after it the tags differ whatever they were before, and the next completion
restarts.

We first compared the epoch itself, then 4 bits wide, which came back to the count's epoch
after 16 epoch writes with no completion between them, so an old count carried on. A tag
written blind could alias in the same way at any width, which is why the epoch write reads the
count side. The kept-tag copy gives it a read port of its own, because completions use the
count table's read port in every cycle.

Created and class feed the B select and the add in cycle 2, so they sit in a narrow table of
their own, whose read mux over the macros is shallower than that of a table with the epoch
beside them. The epoch only rides along to the byte event.

After reset every table is swept to zero at one entry per cycle (``num_qp`` cycles). Epoch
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

Epoch writes run three cycles beside the completions:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - accept; write the epoch table; read the kept tag
   * - 1
     - table read in flight
   * - 2
     - take the kept tag (the newest of the last three count writes to this QP, else the table)
       and complement it
   * - 3
     - write the tag table

A completion in cycle 2 takes the QP's tag from the last three tag writes, else from the
table. The address compares for these, and for the three count writes, are made in cycle 1,
so that only selects stand in front of the add in cycle 2. An
epoch write accepted in the same cycle as the completion comes first. It read the same kept
tag that the completion finds in its count, so its new tag always differs, and the completion
restarts without waiting for it.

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
   * - count and kept tag
     - 1 each
     - 1 each (none if dropped)
   * - class, epoch and tag
     - 1 each
     - 0

Each epoch write is one read of the kept tag and one write each of the class, epoch and tag
tables. At line rate with 64-byte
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
   * - any number of epoch writes with no completion in between
     - each one leaves the QP's tag the complement of the kept tag, so the next completion
       restarts the count
   * - a byte event waits while CNPs are applied to its QP
     - its epoch no longer matches and the event pipeline discards it; the event can miss
       at most 110 CNPs and creates of the QP between the epoch read and its issue, so the
       8-bit epoch cannot come round (specification, section "Byte counter")

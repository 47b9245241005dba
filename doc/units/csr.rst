=======================
Register block (vg_csr)
=======================

The register block is three modules. ``vg_csr_axil`` is the AXI4-Lite slave and turns
each transfer into one register access. ``vg_csr_cmd`` runs the commands. ``vg_csr`` holds
the registers, the shadow and active parameter sets, the commit sequence and the
interrupt, and routes statistics reads to ``vg_stats``. Everything here is flops, about
4,300 of them, most in the two copies of the eight class sets.

Register access
===============

We take one write and one read at a time. The AXI front end holds the write address and
the write data in their own registers, so AW and W may arrive in either order. The write is
performed at the first rising edge after the later of the two handshakes, and the read is
performed one cycle later than a write would be. That one extra cycle is what makes a
write and a read accepted in the same cycle come out write first.

.. list-table:: Access timing, in rising edges after the handshake at edge E
   :header-rows: 1

   * - step
     - write (E is the later of AW and W)
     - read (E is AR)
   * - register updated, side effects
     - E+1
     - E+2 (``TIME_HI`` captured, statistics entry read)
   * - ``bvalid`` or ``rvalid`` high from
     - E+1
     - E+3
   * - ``awready`` and ``wready``, or ``arready``, high again
     - after the B handshake
     - after the R handshake

So a read returns every write whose last handshake came at or before its own AR handshake.
With ``bready`` and ``rready`` held high a write takes three cycles and a read five. The
readies are gated by the synchronized reset itself, so the first access can be accepted on
the first rising edge after reset ends.

An access is refused with SLVERR in these cases, and changes nothing:

* an unmapped address, read or write (the two low address bits are ignored)
* a write to a read-only register, or with ``wstrb`` other than all ones
* a write to ``CMD``, ``CMD_QPN`` or ``CMD_DATA0`` to ``CMD_DATA4`` while ``CMD_BUSY``
* a write to ``COMMIT`` or to any shadow parameter while ``COMMIT_BUSY``

A read of the write-only ``CMD`` or ``COMMIT`` returns zero with OKAY.

Parameters and commit
=====================

The shadow and active copies are kept in ``vg_class_param_t`` and ``vg_glob_param_t``
form, so ``prm_o`` and ``glob_o`` come straight from the active flops. A register write
updates only the fields of its word. A mode of 3 can be written to the shadow set, and the
commit then refuses it.

Writing 1 to ``COMMIT`` bit 0 starts the sequence below. Shadow writes are refused for its
whole length, so the values that were checked are the ones switched in.

.. list-table:: Commit sequence
   :header-rows: 1

   * - state
     - action
     - leaves when
   * - check
     - every class set against its range, in one cycle
     - next cycle, to idle with ``BAD_PARAM`` on a failure
   * - room
     - wait for ``cnp_room_i``
     - ``cnp_room_i`` high, ``drain_req_o`` rises
   * - drain
     - ``drain_req_o`` held high
     - ``drained_i`` high, all active sets switch at that edge and ``drain_req_o`` falls
   * - static
     - ``static_valid_o`` with op ``RU_STATIC``, class 0 to 7 in order, active ``static_rate``
     - eighth transfer, status ``OK``

Every commit sends all eight classes, whether or not their static rate changed. Both
outcomes set ``COMMIT_DONE`` at the same edge that ``COMMIT_BUSY`` falls.

Commands
========

A write to ``CMD`` captures the opcode and class and starts the command engine. The QPN and
data words are not copied, because writes to them are refused until the command ends.

.. list-table:: Command engine
   :header-rows: 1

   * - state
     - action
   * - decode
     - opcode and QPN range check; errors, timebase load and snapshot are decided here
   * - sweep wait
     - create only, until ``sweep_ptr_i`` is above the QPN
   * - send
     - ``cfg_valid_o`` with op, QPN, class and ``CMD_DATA`` bits 129 to 0
   * - response
     - one ``cfg_rsp_valid_i``, which carries the status
   * - destroy wait
     - a destroy answered ``OK`` until ``destroy_done_i`` for its QPN
   * - snapshot
     - one cycle after ``snap_o``, so the snapshot bank is loaded before ``CMD_BUSY`` falls

The pacer reports a destroy done whenever it finishes, which can be before the event
pipeline's response. We therefore latch a matching ``destroy_done_i`` from the cycle the
event is offered, and the response then completes the command at once.

A context read answered ``OK`` writes all five ``CMD_DATA`` words, with bits 159 to 130 zero.
A command with an error leaves ``CMD_DATA`` alone. ``CMD_STATUS`` takes the opcode and the
status together when the command ends, and ``CMD_DONE`` is set at that edge. While a
command runs, ``CMD_STATUS`` still shows the previous command with bit 31 set.

The timebase-load check uses a count of live QPs that the engine keeps itself. It counts up
on a create answered ``OK`` and down on a destroy answered ``OK``. ``tb_load_o`` and
``snap_o`` are single-cycle pulses at the edge after decode.

Interrupt and status
====================

``IRQ_STATUS`` bits are set by ``CMD_DONE``, ``COMMIT_DONE`` and the four ``err_i`` pulses.
When a set and a write-one-to-clear meet in one cycle, the set wins so that no event is
lost. ``irq_o`` is a flop loaded from the next values of ``IRQ_STATUS`` and
``IRQ_ENABLE``, so it follows them with no extra cycle. ``INIT_DONE`` is high once
``sweep_ptr_i`` has reached ``num_qp``.

Statistics reads
================

A read in the statistics range raises ``stat_rd_en_o`` in the cycle before edge E+2, with
address 16c + i for class counter i of class c, or 128 + k for port-drop cause k. ``vg_stats`` returns the
64-bit entry at the next edge and the front end takes the low or the high word by address
bit 2. Counter indexes 14 and 15 of a class and causes 10 to 15 are unmapped.

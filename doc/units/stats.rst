=====================
Statistics (vg_stats)
=====================

``vg_stats`` keeps 122 live 64-bit counters (14 per class for 8 classes, and 10 port-drop
causes) and a snapshot bank of the same size. Software reads only the snapshot bank, so the
two words of a counter, and all counters of one snapshot, come from the same clock edge.

Counting
========

Every input is registered first: the class increments, ``paused_i``, ``port_drop_i`` and
``snap_i``. The class of each increment is decoded to one-hot on the way into that register,
so the next stage needs no decoder.

A 64-bit add with its select logic does not leave much of a 3.0 ns stage, so each counter is
kept as a low word, a high word and a carry bit. The low word adds the increment and stores
its carry out. In the next cycle the high word adds that carry. Each stage therefore holds
one 32-bit add.

.. list-table:: Counter updates per cycle
   :header-rows: 1

   * - counters
     - low word
     - high word
   * - class statistic i (not ``PAUSED_CYCLES``)
     - one shared adder per statistic, on the low word of the one class that has the increment
     - every class, plus its own carry
   * - ``PAUSED_CYCLES`` of class c
     - +1 when ``paused_i[c]`` was high, for every class at once
     - plus its own carry
   * - port drop k
     - +1 when ``port_drop_i[k]`` was high
     - plus its own carry

Each class statistic carries one class per cycle, so one adder per statistic is enough and
saves 91 adders against one per counter. ``class_inc_i[SC_PAUSED_CYCLES]`` is not used, and
an assertion checks that it stays idle. Counters wrap at 2^64.

Snapshot
========

A snapshot loads every bank entry from ``{high + carry, low}``, the same sum that the high
word itself takes at that edge. The snapshot is therefore exact even when a carry is in
flight. For example, with a low word of 0xFFFF_FFF0, a high word of 5 and an increment of
0x20, the cycle after the add holds low 0x10, high 5 and carry 1, and a snapshot taken then
reads 0x0000_0006_0000_0010.

Because ``snap_i`` is registered with the increments, the snapshot holds exactly the
increments presented in the cycles before the one in which ``snap_i`` is high.

.. list-table:: Cycles, with ``snap_i`` high in cycle t
   :header-rows: 1

   * - edge
     - event
   * - end of t
     - ``snap_i`` registered, together with the increments of cycle t
   * - end of t+1
     - bank loaded with every increment of cycles up to t-1, seen by reads from cycle t+2
   * - any later cycle r
     - ``rd_en_i`` with ``rd_addr_i`` gives ``rd_data_o`` after the edge that ends r

The register block holds ``CMD_BUSY`` for one cycle after ``snap_o``, so by the time
software sees the snapshot command finished, the bank is loaded.

Read port
=========

``rd_addr_i`` bit 7 selects the port drops. Otherwise bits 6 to 4 are the class and bits 3
to 0 the statistic. ``rd_data_o`` is a flop, loaded only when ``rd_en_i`` is high. An
address outside the map reads zero, and an assertion flags it, because the register block
never sends one.

Results
=======

Synthesis at the ASAP7 slow corner gives about 56,700 cells and 16,100 flops, and meets the
3.0 ns clock. The longest path is the one-hot select, the shared 32-bit low-word add and the
low-word enable.

============================
Reciprocal (``vg_recip``)
============================

``vg_recip`` turns a rate into the pacer's per-byte interval of 256,000 / rate ns, with no divider.
We normalize the rate, look up a 12-bit seed of its inverse, refine it with one Newton step, and
round the result to a 16-bit mantissa. A final check product decides the last bit, so the mantissa
is the exact quotient rounded to nearest. One update is taken in every cycle and leaves 8 cycles
later.

Ports and ordering
==================

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in
     - rate updates from the event pipeline; ``in_ready_o`` is always high
   * - ``static_valid_i``, ``static_ready_o``, ``static_i``
     - in
     - ``RU_STATIC`` conversions at commit; ``static_ready_o`` = not ``in_valid_i``
   * - ``out_valid_o``, ``out_o``
     - out
     - ``vg_ivl_upd_t`` to the pacer, no ready

The event pipeline always goes first and a static conversion waits for a cycle without a rate
update. ``op``, ``qpn``, ``tc`` and ``gen`` pass through unchanged, and results leave in the order
the updates were taken. Every op is converted, so ``RU_CREATE`` gets the interval of its rate, and
``RU_DESTROY`` carries the interval of whatever rate it holds. An update taken in cycle *n* is on
``out_o`` in cycle *n* + 8.

Number format
=============

The interval is ``mant`` x 2^(``exp`` - 40) ns with ``mant`` in [2^15, 2^16). A rate of 0 is
converted as 1.

.. list-table::
   :header-rows: 1

   * - rate
     - exact interval (ns)
     - ``mant``
     - ``exp``
   * - 12,800,000 (400 Gb/s)
     - 0.02
     - 41,943 (0xA3D7)
     - 19
   * - 32,000 (1 Gb/s)
     - 8
     - 32,768 (0x8000)
     - 28
   * - 3,200 (100 Mb/s)
     - 80
     - 40,960 (0xA000)
     - 31
   * - 1 or 0
     - 256,000
     - 64,000 (0xFA00)
     - 42

``exp`` ranges from 18 to 42.

Datapath
========

Let the rate have ``lz`` leading zeros in 24 bits and ``norm`` = rate << ``lz``, so that
m = ``norm`` / 2^23 lies in [1, 2). The mantissa is 256,000 x 2^p / ``norm`` with p = 21, or p = 22
when ``norm`` > 16,384,000 (there the quotient at p = 21 would fall under 2^15). Then
``exp`` = 40 + ``lz`` - p.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 1
     - select the input, replace 0 by 1, leading-zero count, normalize
   * - 2
     - seed y0 from the table (index ``norm[22:15]``), p, ``exp`` before rounding
   * - 3
     - ``norm`` x y0 as 16 x 12 and 8 x 12 partial products, 1,000 x y0 by shifts and adds
   * - 4
     - error e = 1 - m y0, kept with 22 fraction bits (15 bits signed)
   * - 5
     - (1,000 y0) x e as 16 x 15 and 6 x 15 partial products
   * - 6
     - quotient 1,000 y0 (1 + e) x 2^(p - 15), truncated to 16 bits (``trunc``)
   * - 7
     - low 26 bits of (2 ``trunc`` + 1) x ``norm`` from a 16 x 16 product, a 10 x 8 product and
       an AND of the top multiplier bit
   * - 8
     - round up when bit 25 of that product is set, renormalize ``mant`` = 2^16 to 2^15 with
       ``exp`` + 1

The seeds are 2 / (a + b) for the segment [a, b) of m, rounded to 12 bits, which keeps the seed
error under about 2^-9 and the Newton result under about 2^-17. Before truncation the refined
quotient lies between 0 and 0.28 LSB below the exact one, so the rounded mantissa is ``trunc`` or
``trunc`` + 1.
It is ``trunc`` + 1 exactly when (2 ``trunc`` + 1) x ``norm`` < 2 x 256,000 x 2^p. The right-hand
side is a multiple of 2^26 and the difference is smaller than 2^25, so bit 25 of the product settles
it and we only build the low 26 bits. A tie would need 2 ``trunc`` + 1 to divide 125, which never
happens in range.

Synthesis at the slow corner meets 3.0 ns for the unit on its own, and the estimate of a speed build
shows more than 1.6 ns of slack.

The seed table is generated. ``rtl/gen/vg_recip_table.py`` writes ``rtl/vg_recip_table.svh``,
which ``vg_recip`` includes, so ``rtl`` must be among the include folders of every build.

Accuracy
========

Every one of the 2^24 rates was run through the RTL in simulation and compared with the quotient
rounded to nearest, computed with integer arithmetic; all matched. The relative error of the interval
against 256,000 / rate is therefore that of rounding to 16 bits.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - worst relative error
     - 32,767 / 2^31 = 1.5258e-5, just under 2^-16
   * - rates where it occurs
     - 8,191,875 and 16,383,750 (``mant`` = 32,769)
   * - error at 400 Gb/s
     - -9.5e-7

=================================
Transmit arbiter (``vg_txarb``)
=================================

``vg_txarb`` gives one transmit opportunity per cycle either to the CNP request from the
notification point or to the head of one traffic class. The pacer offers one head per class
(``head_valid_i``, ``head_i``). The arbiter keeps a registered selected class and presents
that class's head as the grant, so a class can be granted in consecutive cycles while the
pacer shows its next head in the cycle after each take. When the selected class has nothing
to present, another class fills the cycle in, so the port does not go idle while some other
unpaused class shows a head. A class whose QP waited for its departure in the pacer is
flagged prompt (``head_prompt_i``), and its head is granted ahead of the round and charged
to its deficit, which can then go into debt.

Registered state
================

.. list-table::
   :header-rows: 1

   * - register
     - meaning
   * - ``sel_valid_q``, ``sel_q``
     - selected class
   * - ``sel_onehot_q``
     - the same class one-hot, which steers the multiplexers at the start of the decision
   * - ``deficit_q[c]``
     - byte deficit of class *c*, 23 bits signed
   * - ``weight_q[c]``, ``triple_weight_q[c]``, ``five_weight_q[c]``
     - ``weight`` of class *c*, three times it and five times it, one cycle late
   * - ``above_limit_q[c]``
     - the deficit of class *c* was above -2 x ``weight`` x 4,096 (the prompt limit) in the
       previous cycle and the class was not granted then
   * - ``prompt_q``
     - ``head_prompt_i`` one cycle late
   * - ``prompt_last_q``
     - class of the last prompt grant presented
   * - ``prompt_wait_q``
     - the grant that waited in the previous cycle was a prompt grant
   * - ``pause_q``
     - ``pfc_i`` one cycle late
   * - ``builder_ready_q``
     - ``cnp_ready_i`` one cycle late
   * - ``grant_wait_q``
     - a grant was presented and not accepted in the previous cycle
   * - ``fill_ready_q``
     - classes that showed a head with ``pfc_i`` low in the previous cycle (the fill-in set)
   * - ``minus_weight_q[c]``
     - minus ``weight`` of class *c*, for the one-visit test of the fill-in and the limit bit

Each cycle
==========

The CNP request passes when ``cnp_valid_i`` is high, its class is not paused in
``pause_q``, ``builder_ready_q`` is high and ``grant_wait_q`` is low. It then goes straight
to ``cnp_valid_o``, and ``cnp_ready_o`` is ``cnp_ready_i`` under the same conditions.

Otherwise the prompt class's head is presented if it has one (a prompt grant). If there is
none, the grant is presented if the selected class is valid, has a head, is not paused and
has a deficit above zero. If it does not, the fill-in class's head is presented instead
when it has one and is not paused. ``take_o`` is the grant handshake and ``take_tc_o`` is the
class of the presented grant.

The prompt class is the first class after ``prompt_last_q`` in round-robin order whose bits
of ``prompt_q``, ``fill_ready_q`` and ``above_limit_q`` are all set. These are registers,
so the choice is ready before the heads arrive and ``head_valid_i`` only gates it, as for the
fill-in.

A grant that waited (``grant_wait_q``) keeps the port. A prompt grant that waited
(``prompt_wait_q``) keeps ``prompt_last_q`` as the prompt class, and any other waiting grant
belongs to the selected class, because the hold keeps it selected. No prompt class is
searched for in either case. If the class of the waiting grant is paused or has lost its
head in the next cycle, the grant is withdrawn and we present nothing, not even a fill-in. A transport may already have
taken the withdrawn payload, and another class's grant in the same cycle would then be
accepted under the old grant's QP. For example, with QP 1 of class 1 waiting and class 3
backlogged, a pause of class 1 leaves ``gnt_valid_o`` low for one cycle, and class 3 is
granted from the cycle after. A destroy always shows up as a lost head, because the pacer
clears a flushed head register and can load the class's next QP only at the following edge.

At the clock edge the selection and deficits move on:

* a grant of the selected class or a prompt grant was presented and not taken: everything
  is held, except that a class with no head loses a positive deficit;
* a prompt grant was taken: the decision of a cycle without a grant is made, and the
  length is then charged to the prompt class from its decided deficit;
* a fill-in grant was presented: the fill-in decision below is taken, and the length is
  charged if the grant was taken;
* otherwise a decision is made, with the taken grant's length charged to its class if there
  was a take.

The decision keeps the selected class while it still has a head, is not paused and its
deficit is above zero. Otherwise the classes that have a head and are not paused are looked
at in round-robin order starting after ``sel_q``, so the old class comes last. Each visit
adds ``weight`` x 4,096 to a deficit that is zero or negative. A class whose deficit is still
not positive after one visit needs more rounds, and when every class is in that state we do
all the rounds in one cycle. The first class in order that needs the fewest rounds is
selected, classes before it get that many visits and classes after it one fewer. A class
without a head keeps a debt and is credited the same visits for its place in the order, but
it stops at zero. A positive deficit of a class without a head is cleared in every cycle.

When no class has a head and is unpaused, the selected class is parked: if it has no head,
it stays selected with a deficit of one visit (``weight`` x 4,096, its own deficit being zero
by then). A head that comes back in the next cycle is then presented at once. Without this,
``sel_valid_q`` fell in the idle cycle and the registered decision added a second empty
cycle, which ended many runs without a grant in the soak (Pacer unit document, Runs without
a grant). The parked class
is served ahead of classes that show a head in the same cycle. None of them had a head in the
idle cycle, so the service and byte share bounds, which are stated for classes with a head in
every cycle, do not change.

Fill-in
=======

The registered decision costs a cycle whenever the selected class has nothing to present.
Before the fill-in, the settled DCQCN throughput run lost about one cycle in 23 (0.9569
grants per cycle), and in every lost cycle the selected class showed no head (it held a QP
not yet due, or had emptied) while another unpaused class showed one. So we keep a second
choice ready. ``fill_ready_q`` holds the classes that
showed an unpaused head in the previous cycle, and the fill-in class is the first class of
that set, in visiting order, that one visit turns positive. The selected class is left out
while its deficit is positive, because it would have presented its own head then. Since the
set and the deficits are registers, the choice is made before the heads arrive, and
``head_valid_i`` only gates the chosen head, just like the selected class's.

The fill-in looks at one round only, which is what the normal search does whenever some
class gets there in one round. We first searched over all four rounds like the other
decisions, but the choice steers ``gnt_o`` and ``take_tc_o``, and in the full top the path
from ``weight_q`` through the credit adders and the round search into the pacer's charge
unit missed 3.0 ns by 85.9 ps. The one-round test (``one_visit``) compares the upper ten
deficit bits with the negated weight (``minus_weight_q``, registered with the weights), so
it does not wait for the adders.

A fill-in grant is a decision in its own right. At the edge the fill-in class becomes the
selected class with one visit's credit, the classes of the set before it get one visit each,
and the grant's length is charged to the fill-in class. The charge can leave its deficit at zero or below,
which is the one way a selected class ends up without a positive deficit
(``p_spent_after_fill``). Such a class has had its turn and is not presented in the next
cycle, where the next fill-in takes over, or the class itself if it is the best candidate
left. The class that was passed over loses its turn like any class without a head. It
keeps its deficit if it was passed over for a pause, and otherwise only a debt.

Take class A at weight 2 with a lone 1 Gb/s QP sending 4 KB packets, and classes B and C at
weight 1 backlogged with 162-byte packets. A's head comes up once every 11,170 cycles. A is
selected, sends the packet and keeps 3,998 bytes, and in the next cycle it has no head. B,
next in order, fills in. It is credited 4,096 and charged 162, and from then on B and C
alternate as before. Two simpler rules fail here. If A kept its turn while B and C filled
in, they would send about 11,000 packets before A's turn ended, far past their byte share
bound of 26 packets per turn. If A kept its turn and the fill-ins were charged, B and C
would run out of deficit after about 52 cycles and the port would go idle anyway.

Because the set is a cycle old, a head that appears in the current cycle cannot be used for
a fill-in, and a fill-in class that was granted in the previous cycle can turn out to have
no head. When every class of the set needs more than one visit (weight 1 with 4,194-byte
packets, a deficit below -4,096), there is no fill-in either. Each of these leaves the cycle
empty, and the decision at its edge starts a new turn with all its rounds. The last case is
the one in which a fill-in can move an empty cycle rather than remove it: the fill-in spends
its class's deficit, and the cycle after it stays empty although the heads have not
changed. ``no_idle_cycle`` in the proof leaves out exactly that state. The
specification states when a grant is guaranteed (Arbitration), and the proof checks that
statement as ``no_idle_fill``.

Prompt grants
=============

A prompt grant is not part of the round. At the edge of its take we make the decision of a
cycle without a grant (``idle_state``), and then charge the length to the prompt class from
the deficit that decision left it. A selected class that still has a head, is not paused and
is above zero therefore carries on with its visit in the next cycle, and the other classes
keep their deficits. A prompt class needs a deficit above two quanta of debt
(-2 x ``weight`` x 4,096), so a paced class can take about its share between two visits
ahead of the round before it has to pay back. A fixed limit of 8,192 bytes held a class of
high weight far below its share. The debt is
paid back by the visits of later decisions, whether or not the class shows a head, and a
class without a head is never credited above zero.

Take class A at weight 2 with a lone 1 Gb/s QP sending 4,194-byte packets, and classes B and
C at weight 1 backlogged with 162-byte packets. B is selected when A's QP becomes due. The
pacer raises A's prompt flag, and in the cycle after A's head shows with the flag,
A's head is granted. A goes from 0 to -4,194, and B is granted again in the next cycle as if
nothing had happened. When B's visit ends, the decision that selects C passes A, which has no
head by then, and credits it 8,192, but A stops at zero. A's limit is -16,384, so it could
have taken three more such packets before the visit.

A selection that is not valid or whose deficit is spent is replaced at the edge of the take,
with every round the search needs credited at once, so the next cycle has a selected class
to grant. We used to hold the selection here. With classes in prompt debt no fill-in could
then take the next cycle, which stayed empty, and the settled DCQCN throughput test lost
cycles that way. The selected class can still be spent after a prompt take when it was the
prompt class itself and the charge took it to zero or below.

Deficits
========

A class can only be positive at a visit if it was paused while selected. It then takes its
turn with what it has left and gets no new credit, because crediting it again let a class of
weight 255 overflow its deficit after three such pauses. In the logic this only changes the
first-round value of a positive class (``visit_credit``); its round flags are the same
either way. A normal grant needs a deficit above zero and a prompt grant one above its
prompt limit, so a class's deficit lies between -(2 x ``weight`` x 4,096 + 16,382) and one
credit. That is -24,574 at weight 1 and -2,105,342 at weight 255, so the deficit is 23 bits
wide. The deepest debt takes six visits at weight 1, four at weights 2 and 3 and three
above, so the six rounds of a decision always suffice while the weight stays. After a
commit lowers a weight, a debt can be deeper than six new visits, and the sixth round then
clears it. ``p_deficit_bound`` checks the range of weight 255 for every class in every
cycle, because the bound of the current weight does not hold across such a commit.

The limit bit is compared like the one-visit test, on the registered deficit: its bits above
bit 12 are compared with ``minus_weight_q``, and the low 13 bits only need to be nonzero on
equality. The bit therefore describes the deficit of the previous cycle. Only a take lowers a
deficit, so a class taken in that cycle is held back for one cycle, and the lag can only delay
a prompt grant. We first compared the next deficit, which put the compare behind the decision
and the prompt charge: the full top's synthesis gave -98.2 ps from ``deficit_q`` into
``above_limit_q``. A class now gets a prompt grant at most every other cycle, and the
selected class or a fill-in takes the cycles between.

The service bound in the specification (Arbitration, Service bound) rests on the same rule.
Since every visit starts a turn of at most one credit, a class that waits needs at most
``r_c`` visits of its own, and every other class gets at most one turn between two of them.
A fill-in is such a visit, found in the same order, so neither bound changed its form with
it. A waiting class is always in the fill-in set, so a fill-in that goes past it credits it
a visit like any search.

Example: weights 1 and 2, both classes backlogged with 4,194-byte packets. Class 0 gets
4,096, sends one packet and ends at -98. Class 1 gets 8,192, sends two packets and ends at
-196. On the next visit class 0 starts from 3,998, and so on. A single backlogged class with
16,383-byte packets at weight 1 is granted every cycle, because the one-cycle multi-round
credit never leaves an empty cycle.

How the decision is built
=========================

The decision has to fit in one cycle together with the pacer's head logic in front of it,
so we keep everything that depends only on registers away from the late inputs
(``head_valid_i``, the head lengths and ``gnt_ready_i``).

The weights are registered, because they come from the register block and only change at a
commit. A new weight is used from the second cycle after the switch. Every cycle each class
gets its deficit plus 1 to 6 visits (``credit``), and a flag per visit count that says
whether the sum is positive. For large weights the sums of five or more visits wrap in 23
bits. That does no harm for a class with a head, because the search stops at the first round
that turns positive, and a class without a head is cleared from that round on
(``cleared``), so the wrapped sums are never used. Since a visit adds a multiple of 4,096, each of these adds is
only 10 bits wide. The first class in the visiting order is found with a mask per class
that depends only on ``sel_q``. A class takes the full rounds when no candidate lies before
it, so the candidates are two gates away from the deficit multiplexers.

Six decisions are built side by side, and the presented grant and ``gnt_ready_i`` pick
one at the end:

.. list-table::
   :header-rows: 1

   * - case
     - decision
   * - no grant presented
     - keep or search over every eligible class, using ``credit``
   * - selected class presented and taken
     - see below
   * - selected class or prompt grant presented and not taken
     - hold, and clear the positive deficits of classes without a head
   * - prompt grant presented and taken
     - the decision of a cycle without a grant, with the prompt class then charged its
       length
   * - fill-in presented and taken
     - the one-round fill-in search, with the fill-in class charged its length
   * - fill-in presented and not taken
     - the one-round fill-in search without the charge

After a take, only the selected class's numbers depend on the head length. That class comes
last in the visiting order, so it is selected again only if it needs fewer rounds than
every other eligible class (or keeps a positive deficit, or is alone). We therefore search
over the other classes without the length, and the length only chooses between that result
and "the old class wins after *r* rounds". For example, with the old class needing 2 rounds
after its packet and the best other class needing 2 as well, the other class wins, because
it comes first. The lengths are compared against the finished sums (``credit`` of the
selected class) rather than subtracting first, and the subtraction for the new deficit runs
beside the decision. The sums are marked ``keep`` to stop synthesis from moving the adders
behind the selection multiplexers, which it otherwise does to share them.

The fill-in search runs from registers only. Its charge is subtracted from every class's
one-visit credit in parallel (``fill_charged``, kept whole for the same reason as the sums),
so the choice of class only drives a multiplexer behind the subtractors. With a single
subtractor after the choice, the unit's register-to-register slack was 48.9 ps. The
decisions after a take come last in the final multiplexer, behind one select each, because
they carry the length. The prompt class comes straight from registers, so its credits for
every number of rounds are picked by one multiplexer and the prompt length is taken off each
of them before a second copy of the decision without a grant picks one. With a single
subtractor behind that decision, the full top's synthesis gave -103.6 ps from one class's
deficit into another's. The limit bits are compared on the registered deficits.

The classes allowed to present (``prompt_allow``, ``sel_allow``, ``fill_allow`` and their OR)
and the CNP class allowance are register-only vectors marked ``keep``, so ``head_valid_i``
reaches ``gnt_valid_o`` and ``take_o`` through one AND-OR, and ``cnp_i.tc`` through one
multiplexer. ``take_tc_o`` names the class of the presented
grant, so it is no longer a register output and arrives in the pacer with ``take_o``. No
combinational path runs from ``gnt_ready_i`` or ``cnp_ready_i`` to ``gnt_valid_o`` or
``cnp_valid_o``.

Statistics
==========

``stat_grants_o`` and ``stat_grant_bytes_o`` are registered one cycle after the take, by
the granted class.

Timing
======

Synthesis at the ASAP7 slow corner, against 3.0 ns, gave these slacks (ps). Before the
changes above, the quantum multiply, the deficit adds, the length subtraction and the search
all ran in series from the register block's weights, and the arbiter failed inside the top.

.. list-table::
   :header-rows: 1

   * - version
     - cells
     - area (um2)
     - setup, unit alone
     - reg-to-reg, unit alone
     - in top
   * - weights and length in series
     - 10,293
     - 1,215
     - 32.3
     - 229.9
     - -211.4
   * - multi-round decision, before the visit-credit rule
     - 3,603
     - 509
     - 130.2
     - 686.3
     - 269.3
   * - visit-credit rule
     - 3,937
     - 546
     - 307.3
     - 817.3
     - not run
   * - parked selection
     - 4,092
     - 569
     - 96.3
     - 690.6
     - 69.0
   * - fill-in over four rounds
     - 6,007
     - 801
     - 75.5
     - 291.7
     - -85.9
   * - one-round fill-in
     - 5,553
     - 746
     - 157.9
     - 440.9
     - met
   * - no fill-in while a grant waits
     - 5,428
     - 732
     - 124.9
     - 486.2
     - -13.0
   * - prompt grants and kept debts
     - 8,642
     - 1,140
     - 34.7
     - 259.8
     - not run
   * - prompt limit of two quanta (current)
     - 8,962
     - 1,189
     - 58.9
     - 271.0
     - not run

The visit-credit row comes from ``make synth SYNTH_TOPS="vg_pacer vg_txarb"`` and the last
three rows from ``make synth SYNTH_TOPS=vg_txarb``. The visit-credit rule adds one multiplexer level
on paths that start at registers, and the run-to-run spread of synthesis is larger than that.
The parked selection puts a multiplexer behind the test that no class has an unpaused head,
which depends on ``head_valid_i``, so it takes most of its toll from the setup column. The
fill-in over four rounds put the credit adders and the round search in front of ``gnt_o``,
and in the full top its worst path ran from ``weight_q`` into the pacer's charge register.
The one-round fill-in takes them off that path, and the unit's worst paths start at the
head inputs again. In the full top on that RTL none of the 205 failing endpoints starts or
ends in the arbiter, so its in-top figure is only known to be positive. The in-top figures are the arbiter's worst slack in the synthesis of the
whole design on that RTL. Before the parked selection, the worst arbiter path in the top
started at the pacer's report snoop and ended in ``deficit_q``. The unit run gives every
input 900 ps of the period on the far side, so its setup column is the port budget and not
a failing path. In the row before the current one the worst port path runs from
``head_valid_i`` to ``take_o``, and in the full top one failing endpoint starts in the
arbiter, ``deficit_q`` into ``head_near`` of a pacer class head.

A rerun of the unit on that RTL, just before the prompt grants went in, gave 5,611 cells,
747 um2, 64.2 ps setup and 617.8 ps register to register, so the current row is best
compared with that run. The worst port path now runs from ``cnp_i`` (the request's class)
to ``take_o`` with 34.7 ps left, against 64.2 ps in the rerun, and ``take_tc_o`` has 151.5 ps
left from ``head_valid_i``, against 225.4 ps. The worst register-to-register paths end in
``above_limit_q``. Most of the extra area is in the two extra rounds and in clearing the
debts of classes without a head in the three searches.

With the prompt limit at two quanta, the unit was synthesized before and after the change
on the same machine. The run before gave the figures of the previous row again, with an
estimate after layout of -39.6 ps. After it, the worst port path still runs from ``cnp_i``
to ``take_o`` with 58.9 ps left, ``take_tc_o`` has 178.0 ps left, the register-to-register
slack is 271.0 ps and the layout estimate is -20.4 ps on the same port path. The wider
deficit and the per-class limit compare cost 320 cells. The limit bit is not on the worst
paths, so the gain is the spread between runs rather than the change. We also tried
choosing ``take_o`` by the request class among takes worked out per class, which gave
35.1 ps and an estimate of -40.7 ps, so it was left out. The full top has not been
synthesized on this RTL, so the arbiter's slack inside it is not known.

=========================================
Sinoite-MBIST protocol models
=========================================

1. Overview
===========

Two protocols of the subsystem carry ordering and replay rules that are hard to
get right in RTL: the request/response protocol of the test network ring
(sno_net) and the sideband between the hub and each controller. Both are
described as Murphi models in ``model/`` and checked exhaustively with the
Rumur model checker at the smallest size at which requests collide. In both
models a message that a state does not expect is an error.

``make model`` generates each verifier with Rumur, compiles it with
``cc -O2 -mcx16`` and runs it. The target fails when a model reports an
assertion or invariant failure, a deadlock, a violated liveness property or a
cover point that was never reached. It is not part of CI. The Debian package
rumur provides the checker. Generated files are placed in ``build/model/``.

2. Ring model
=============

2.1 Contents
------------

``model/ring.m`` contains one master and two nodes on a ring of three link
stages (master to node 0, node 0 to node 1, node 1 to master). Each link stage
is an ordered channel holding one packet. A packet is atomic, so flits, framing
and the CRC itself are not modelled. The master keeps one access outstanding
and numbers requests per node. A node keeps the sequence number of the last
request it executed, that response and a valid bit.

The environment can at any time corrupt a packet in a link stage, lose it, or
reset a node. A corrupted packet is dropped by whichever receiver consumes it.
Because a corrupted header may name any destination, a corrupted packet may be
consumed by either node or reach the master. A node reset clears the valid bit
and drops a response the node has not yet sent.

Each access is a plain request or a destructive one (a FIFO pop). Ghost state
counts the executions of the access in progress and marks each cached response
with whether the access in progress produced it.

The model parameters are listed below.

============================  =======  =================================
Parameter                     Model    Design
============================  =======  =================================
Nodes                         2        1 to 8
Sequence number modulus       4        16 (``SEQ_W`` = 4)
Retries after the first send  3        3 (``RING_RETRY_LIMIT``)
Consecutive LINK limit        3        at most 15, see rule N7
============================  =======  =================================

2.2 Properties
--------------

The following are checked in every reachable state or transition:

- A destructive request is never executed twice.
- An access that completes with status OK was executed exactly once.
- An access that ends with LINK or NOT_READY was executed at most once.
- The master completes an access only with a response produced by that access.
- The master never receives a good request, and never a good response that
  does not match the outstanding node and sequence number.
- No packet is sent into an occupied link stage, and the ring is empty between
  accesses.
- No deadlock, and from every state the outstanding access can end
  (liveness).

Three cover points must be reached: a retry answered from the cache, a retry
refused after a node reset, and both nodes marked down.

2.3 Rules
---------

The rules below were decided while writing the model. The RTL and the
specification must follow them.

N1. Every resend sets the retry bit of the header (one of the reserved bits).
    The first send of an access has it clear. The sequence number, destination
    and payload of a resend are those of the first send.

N2. A node always executes a good request whose retry bit is clear, and stores
    its sequence number and response with the valid bit set.

N3. A retried request whose sequence number equals the cached one, with the
    valid bit set, is answered from the cache and is not executed.

N4. A retried request whose sequence number differs from the cached one, with
    the valid bit set, is executed as in N2. Its first send never reached the
    node.

N5. A retried request that finds the valid bit clear is not executed. The node
    answers NOT_READY, and the master ends the access with NOT_READY. The first
    send may have executed before the node was reset, so executing the retry
    could pop a FIFO twice.

N6. The master advances the sequence number of a node at the end of every
    access to it, whatever the outcome (OK, an error status, NOT_READY or
    LINK). After a LINK error the node may hold the failed request in its
    cache, so that sequence number must not be reused.

N7. The master counts consecutive LINK errors per node and clears the count on
    any access that completes with a response. When the count reaches the
    down limit, the node is marked down and every later access to it ends with
    LINK at once, without sending. Only a reset of the core clears the mark.
    The limit must not exceed the sequence number modulus minus one (15).
    Otherwise, after a run of LINK errors in which nothing reached the node, a
    retry can wrap onto a sequence number still in the cache and receive the
    response of an older access.

N8. The resend timer expires only after nothing of the access can remain on
    the ring (longest round trip plus node service time). The model lets the
    timeout fire only when no packet or pending response of the access exists.
    A good request returning to the master and a good response that does not
    match the outstanding access then cannot occur. The RTL still drops and
    counts both.

N9. A packet with a bad CRC at the master is dropped and counted. The master
    can resend at once, because nothing else of the access is on the ring.
    The model covers this as a timeout firing at that point.

3. Sideband model
=================

3.1 Contents
------------

``model/sideband.m`` contains the hub and two controllers with two collars
each. The collar weights are 1, except one collar of weight 2, and the budget
is 1, so one collar is admitted at a time and one is denied BUDGET. Each
direction of each channel is a FIFO of depth 2. Sending needs room in the
FIFO.

The hub messages are START, ABORT, GRANT, DENY, PAUSE, RESUME and
ABORT_COLLAR. The controller messages are ADMIT, RESULT and DONE. The hub
serves admission requests oldest first. Verdict FAIL travels exactly like PASS
and is left out.

The environment raises a collar acknowledge only while its quiesce request is
asserted, and can drop it at any time. The quiesce timeout can fire at any time
while the hub waits for the acknowledge, and at any time while the
acknowledge is low during a test. A run either can or cannot be aborted,
chosen when it starts, so that runs without an abort must also end. An abort
can come at any time during a run that allows it.

3.2 Properties
--------------

The following are checked:

- Each admission request ends in exactly one GRANT or one DENY.
- Each GRANT ends in exactly one RESULT, also after ABORT or ABORT_COLLAR.
- The weight sum always equals the weight of the collars that hold weight, and
  never exceeds the budget.
- A collar holds its quiesce request exactly while it holds weight, and an open
  grant keeps both until its RESULT.
- A controller tests a collar only while the collar has an open grant.
- DONE arrives only when every exchange of that controller is closed.
- No deadlock, and from every state the run can end with DONE from every
  controller (liveness).

Five cover points must be reached: ABORT queued behind a GRANT, ABORT crossing
a RESULT, PAUSE crossing a RESULT, ABORT_COLLAR crossing a RESULT, and two
collars waiting for the budget.

3.3 Rules
---------

S1. On ABORT the hub denies with ABORTED every admission of that controller
    that it has not granted yet (queued, waiting for the acknowledge, or
    granted but not yet sent), and withdraws quiesce and weight with that
    denial. An ADMIT that arrives after the abort is denied ABORTED. The hub
    never sends GRANT after ABORT on the same channel.

S2. A GRANT sent before the ABORT reaches the controller first. The controller
    starts the collar and ends it with RESULT(ABORTED) when the ABORT arrives.
    A GRANT received after ABORT is answered with RESULT(ABORTED) at once. In
    the model that case is an error, because in-order channels and S1 rule it
    out.

S3. The hub releases weight and quiesce only on the collar RESULT or on its own
    DENY. ABORT, PAUSE and ABORT_COLLAR release nothing.

S4. While a collar is granted, the hub sends PAUSE when the acknowledge is low
    and the controller was last told running, and RESUME when the acknowledge
    is high and the controller was last told paused. Changes of the
    acknowledge while the channel is full are merged. The controller treats a
    second PAUSE or a RESUME without PAUSE as an error.

S5. When the acknowledge stays low for the quiesce timeout during a test, the
    hub sends ABORT_COLLAR(QUIESCE_TIMEOUT) and keeps weight and quiesce until
    the RESULT. The controller answers with RESULT(ABORTED) and goes on with
    its next collar. A quiesce timeout before the grant ends in
    DENY(QUIESCE_TIMEOUT).

S6. The controller ignores PAUSE, RESUME and ABORT_COLLAR for a collar whose
    verdict it has already reached or sent. A RESULT that crosses any of them
    stands as sent (PASS or FAIL), and the hub closes the grant with it.

S7. An ABORT that crosses a RESULT leaves that RESULT as sent.

S8. Neither end makes acceptance of an incoming message wait for room in its
    outgoing channel. A reply that is owed (GRANT, DENY, PAUSE, RESUME,
    ABORT_COLLAR, RESULT) is held as collar state and sent when the channel
    has room.

S9. The hub raises the quiesce request of a collar again only after the
    acknowledge of its previous request has fallen.

S10. A collar whose weight exceeds the budget is denied BUDGET when its ADMIT
     arrives.

4. Results
==========

The results below were measured with ``make model`` on an 8-thread host with
Rumur 2025.02.02. The time is the verifier run alone, which varied between
30 s and 40 s for the sideband over repeated runs. The whole target, with
generation and compilation, took 62 s.

=========  ==========  ===========  ======  ========
Model      States      Rules fired  Time    Result
=========  ==========  ===========  ======  ========
ring       416,048     1,680,752    3 s     no error
sideband   1,266,432   7,370,780    40 s    no error
=========  ==========  ===========  ======  ========

5. Planted faults
=================

Each model was run once per planted fault, with the fault applied to a copy of
the model, to show that the checks can fail. Every fault below was caught.
The models in ``model/`` are unchanged by these runs.

========  ===============================================  =========================================
Model     Fault                                            Reported
========  ===============================================  =========================================
ring      node executes a retried request with the         destructive request executed twice
          cached sequence number again
ring      node has no valid bit and resets the cached      access completed with the response of
          sequence number to 0                             another access
ring      node ignores the retry bit (cache lookup on      destructive request executed twice
          every request, as in the first model)
ring      master keeps the sequence number after LINK      access completed with the response of
                                                           another access
ring      consecutive LINK limit equal to the modulus (4)  access completed with the response of
                                                           another access
ring      timeout fires while the access is on the ring    packet sent into an occupied link stage
sideband  controller sends no RESULT when ABORT arrives    DONE with an exchange still open
          during a test
sideband  hub releases weight of a granted collar on       weight sum invariant
          ABORT
sideband  hub releases weight when it sends ABORT_COLLAR   open grant keeps its weight and quiesce
sideband  over-budget collar queued instead of denied      deadlock
sideband  each end reads its input only with room in its   liveness "every run ends with DONE"
          output
sideband  controller treats PAUSE after its verdict as an  PAUSE after the result
          error
========  ===============================================  =========================================

6. Counterexamples and test cases
=================================

The first ring model followed the original node rule, a cache lookup on every
request. It failed with a destructive request executed twice: the pop executed,
the node was reset while its response was pending, and the resend executed
again. Rules N1 to N5 are the fix. The next run deadlocked with both nodes
marked down, which led to the reset clearing the mark in N7. The sideband model
found no counterexample in its first run. The planted faults in section 5
show the cases that its rules guard.

Each counterexample and planted fault trace gives a test case. T1 to T7 belong
to the ring unit testbench and T8 to T15 to the top-level tests.

====  ==========================================================  ==========================================
Test  Stimulus                                                    Expected
====  ==========================================================  ==========================================
T1    FIFO pop to node 1, response dropped on the link, node 1    resend answered NOT_READY, FIFO popped
      reset before the resend arrives                             once, access ends NOT_READY
T2    FIFO pop to node 0, response dropped once                   resend has the retry bit set, answered
                                                                  from the cache, FIFO popped once, OK
T3    core reset, first request to node 0 (sequence number 0)     resend answered NOT_READY and not
      dropped before node 0                                       executed
T4    write to node 1 executed, every response dropped until      next access to node 1 uses the next
      LINK, then a read to node 1 with its first send dropped     sequence number, the read is executed and
                                                                  returns read data, not the write response
T5    down limit of consecutive accesses to node 0 with every     node 0 marked down, next access ends LINK
      request dropped, then a core reset                          with no ring traffic, accesses work after
                                                                  the reset
T6    request for node 1 corrupted between node 0 and node 1,     dropped and counted, resend executes once
      and a response corrupted on its way to the master
T7    response arriving with a bad CRC                            dropped and counted, one resend, OK
T8    ABORT while a GRANT is in the channel                       RESULT(ABORTED) for that collar, weight
                                                                  released once on it, then DONE
T9    ABORT while an admission is queued or waiting for the       DENY(ABORTED), quiesce withdrawn at once,
      acknowledge                                                 no GRANT after ABORT, then DONE
T10   acknowledge falls just after the last operation, RESULT     PAUSE ignored, verdict as sent, weight and
      sent before PAUSE arrives                                   quiesce released once
T11   acknowledge falls and stays low past the quiesce timeout,   ABORT_COLLAR ignored, PASS stands, one
      RESULT(PASS) crosses ABORT_COLLAR                           release, no second RESULT
T12   acknowledge falls during a test and stays low past the      ABORT_COLLAR(QUIESCE_TIMEOUT), then
      quiesce timeout                                             RESULT(ABORTED), next collar tested
T13   acknowledge falls and returns within the quiesce timeout    PAUSE then RESUME, test completes with
                                                                  its normal verdict
T14   collar weight above the budget                              DENY(BUDGET) at once, next collar tested
T15   sideband ready held low in both directions while PAUSE,     no lock-up, every exchange closes once
      RESUME and RESULT are owed, then released                   and DONE arrives
====  ==========================================================  ==========================================

7. Limitations
==============

The ring model leaves out flits, framing errors, the CRC polynomial, repeater
stages, the node register stage, more than two nodes, read data and response
statuses other than OK and NOT_READY. Corruption is always detected, which the
CRC-16 guarantees only for bursts of up to 16 bits. The sequence number
modulus is 4 instead of 16. Time is not modelled, so the timeout is an
assumption (N8) that the specification must back with numbers. A reset of the
master alone is not modelled, because the master and the nodes share the core
reset.

The sideband model leaves out the repair table entry carried with a GRANT, the
BIRA result, the watchdog (which acts as an abort), writes of the budget
register, the power-on run, the collar ownership handshake and the functional
clients. It has two controllers, two collars each and a budget of one.

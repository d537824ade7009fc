==========================
Lacquer-TSN known issues
==========================

1 Status
========

This is the one list of failing tests, missed targets, features not yet
built and weaknesses found by review or by reasoning. Each line gives the
reason. A release needs every feature and no known data corruption or hang.

2 Features not built
====================

The features below are specified but not built.

.. list-table:: Features not built
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Flow meters
     - Not built. Every commit answer is "no drop", no frame is dropped with
       reason METER and the meter registers answer SLVERR, although
       ``LQ_CAPABILITY[0]`` reports the per-stream functions. The plan's meter
       RAM also needs a read and a write per metered commit, which one
       single-port RAM cannot serve at one commit per cycle, so the meters
       need flops or a second RAM port.
   * - Stream gates
     - Not built. No frame is dropped with reason SGATE and the stream gate
       registers answer SLVERR.
   * - Colour-aware metering
     - The commit request carries no frame colour, so it cannot be built on
       the present interface.
   * - Calendar-exact presentation time
     - Selection uses a constant earliest presentation time per port kind
       (1G 328 ns, 10G 344 ns, host 304 ns) instead of the read slot position,
       so scheduled frames are held longer than needed.
   * - Formal proofs, line and branch coverage
     - The ``formal`` and ``coverage`` targets are not built and fail when
       run, and no SymbiYosys property exists yet.
   * - Whole-design synthesis and layout
     - ``make synth`` and ``make pnr`` do not exist. Synthesis timing was run
       per unit by their designers only (section 4).
   * - CSR access to the packet RAM
     - Not built; the register map has no register for it.

3 Failing tests and missed targets
==================================

The tests and targets below fail or were not measured.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - State
   * - Latency, 1G to 1G
     - The limit is 120 core cycles from last ingress byte to egress SFD.
       ``top_latency_sim`` (``make test``) measures 120.0 to 120.2 over three
       seeds. No attempt to shorten the path has been made yet.
   * - ``top_dr3_shared_sim``
     - With the shared pool nearly full, one 1,518-byte best-effort frame
       that the reference model counts as admitted is dropped, and the copy
       refusal counts differ from the model's ranges. The reserved class
       loses no frame. Not yet analysed whether the design or the model is
       wrong.
   * - Mutant survivors
     - Of the 30 mutants of ``dv/mutants/mutants.tsv`` (``make mutants``),
       18 are killed and 12 survive: M01, M06, M15, M18, M20, M23, M24,
       M31, M33, M34, and M08 and M19, whose test did not finish within the
       wall-clock limit. Each needs a test that kills it or an equivalence
       proof. ``dv/mutants/known_survivors.tsv`` gives the reason for each.
       Five rows of the first draw (M03, M05, M09, M12, M21) left the table
       because a later fix changed their lines, and M31 to M35 were drawn in
       their place.
   * - Scheduled traffic at the top level
     - No top-level test runs a real gate schedule, timestamps, a time step
       or slew, the shaper, the ppm extremes of DR-5 or the latency of host
       and 10G pairs (DR-9). These targets are not measured.
   * - Directed tests of DR-11 and DR-12
     - No test runs a list change requested seconds ahead or a gate closed
       for longer than 2.1 s (DR-11), and no test sends back-to-back 10G
       frames for milliseconds to show egress at line rate (DR-12). The
       fixes are in the design and covered by unit tests only.
   * - Continuous integration time
     - The aim is ten minutes for ``make lint test elab``. A Verilator build of
       the whole switch takes about 11 minutes on its own, so a run takes
       longer.

4 Weaknesses
============

The weaknesses below were found by review, by the unit designers or by
reasoning. None is known to corrupt data in the tested configurations.

.. list-table:: Weaknesses
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Gate look-ahead
     - The walker keeps the current and next window of each class only, and
       shows the next window after the current one closes, so a closed gap
       shorter than about 340 ns delays a scheduled frame.
   * - Gate change
     - A change time is taken as no earlier than the end of the scanned range
       (up to 32,768 ns ahead). A second change request that replaces a
       pending one after the old cycle was cut or extended keeps that cycle.
   * - Header FIFOs
     - A sustained flood of runts can overflow the header FIFOs of lq_parse.
       This is asserted, not handled.
   * - Filter counters
     - The filter counter queue loses counts when filtered commits run above
       one per three cycles for long. This is asserted, not handled.
   * - Egress length
     - A tag inserted into an untagged frame of 2,044 stored bytes wraps the
       11-bit egress length. Only reachable with ``LQ_MAC_MAXLEN`` above 2,047.
   * - Discard walker
     - One frame at a time, at most one chunk every second cycle, in slots
       left unused by their owners.
   * - Residence removal
     - One removal per port per cycle and at most one per queue every third
       cycle. The discard list of a port is a stack, so removed copies of one
       port are released in no fixed order.
   * - Commit latency
     - Last word to enqueue takes 11 cycles against 10 in the budget for 10G
       and host ingress.
   * - Receive stamps
     - Pairing of stamps with frames by sequence number is not exercised by
       any test.
   * - XGMII
     - Domain resets and receive overflow of the XGMII ports are not covered
       by a test.
   * - MAC counters
     - A preamble error is not counted when another is still pending. Frames
       in the transmit FIFO at a transmit reset are counted in TX_FRAMES but
       lost.
   * - Register bus
     - An acknowledgement that arrives after the 64-cycle watchdog is taken as
       the answer to the next request to the same unit.
   * - Transmit disable in mid-frame
     - Clearing ``LQ_MAC_CTRL[1]`` while the transmit domain stays up leaves
       part of a frame in the transmit FIFO with no end word, so the
       transmitter can take the next frame's words as the rest of it.
   * - Host frames, two-state start
     - ``top_random_init_sim`` passes, but an earlier run saw
       ``s_axis_tready`` high at the first core edge in reset under the
       simulator's two-state random start. Not analysed further.
   * - Clock crossings
     - Metastability is not simulated, and one planted fault in the FIFO's
       read-valid mask was not caught by its test. The crossing scheme assumes
       neither clock is more than three times faster than the other.
   * - RAM macro branch
     - The bank-select register of a tiled RAM has no reset, and its read can
       pass the end of the row array when the row count is not a power of
       two. Synthesis lint does not see that branch.
   * - Protocol models
     - The Murphi models were cut to one sending write engine (message model)
       and three chunks and one writer (pipeline model), and liveness from
       every state is not checked. Two planted faults were not caught there.

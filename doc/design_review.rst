Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and
got only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the plan later added the cases
marked S1 to S5. Each row gives the failing case, its severity, the fix now in the
design, and the test or run that covers it. A covering test named here that does not
pass yet is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A legal point near the right edge (W = 1280, s0 = 3, x = 1264.5) samples the
       orientation lattice past the last stored column. Reading zero there turns a
       side-4 Haar response into minus a whole band's integral and the angle is random.
     - Serious
     - One border rule: pixels outside the frame are zero, so the integral clamps right
       and below. The SII ring keeps a clamp column and clamp row, Haar responses are
       stored with one margin column and row on each side, and the producer flushes the
       last Haar row at end of frame before the frame's end is published.
     - ``msr_border``, ``ori_border``, ``top_border``
   * - R2
     - At s0 = 3 and an angle of pi/4 a point at scaled row 132.8 reads rows 116 to
       150, 35 rows, so a 34-row window loses a row in legal traffic.
     - Serious
     - Window rows are computed per point from its exact position (see S2), the sample
       step is one cell, and the Haar ring keeps 50 rows.
     - ``msr_deadline``, ``top_diag``
   * - R3
     - Four synchronized cameras at a 1,400-cycle line period offer 3.7 pixels per clock
       to a two-lane detector and overwrite its lag rows within eight lines.
     - Serious
     - Ingress contract: a per-stream minimum line period, and the sum of width over
       line period within the detector's capacity. Early lines are accepted and
       counted as timing errors. The same period bounds the deadline check.
     - ``fe_four_streams``, ``fe_contract_violation``
   * - R4
     - The integral recurrence reads the row above from the single-port line buffer
       while the detector reads the same row.
     - Serious
     - Column sums live in a private two-port RAM in ``bs_iig``. The line buffer is
       written by ``bs_iig`` and read only by ``bs_det``.
     - ``fe_blobs_single``
   * - R5
     - A width change armed for the next frame is applied at ingress while the detector
       still works on the old frame's last rows, so old candidates use the new width.
     - Serious
     - Start and end of frame tokens carry the configuration epoch in order through
       ``bs_iig``, ``bs_det``, ``bs_nms`` and ``bs_adm``. Each unit switches when the
       token passes.
     - ``fe_back_to_back``, ``top_width_change``
   * - R6
     - A short line ends a frame at row 480 while a point's window reaches row 252 of
       the scaled grid. The next frame's first rows match the tags and are sampled into
       the old point.
     - Serious
     - Row tags carry the frame, end of frame publishes the actual last row, and
       samples past it are clamped.
     - ``msr_trunc``
   * - R7
     - A reset of the block alone in mid-burst leaves the interconnect expecting the
       rest of the burst, and the next record's beats complete it.
     - Serious
     - A reset with bursts outstanding must reset the interconnect too. For a reset of
       the block alone, software sets ``HALT`` and waits for ``IDLE``.
     - ``wr_reset``, ``top_reset_mid_frame``, ``top_halt_reset``
   * - R8
     - With two record credits per engine, point n + 2 waits for point n's record to
       leave, and a write latency over about 170 cycles pushes the interval past 640.
     - Serious
     - Four credits per engine. A slot is freed at its record's last W beat.
     - ``engine_ori_interval``, ``top_perf_engine``
   * - R9
     - The threshold loop steered on candidates before the caps settles with most grid
       cells empty.
     - Serious
     - The loop steers on admitted points.
     - ``sched_caps``, ``top_threshold_loop``
   * - R10
     - A 23-bit scaled integral allows only 3 fraction bits of interpolation, far from
       the accuracy targets.
     - Serious
     - The store keeps the full 28-bit integral and the SII lane interpolates exactly
       with 8 fraction bits per axis, modulo 2^36.
     - ``desc_lane``, ``tlm_float_wide``, ``top_accuracy``
   * - R11
     - One stream alone can use at most 1.85 engines, because one store has one reader.
     - Serious
     - None possible under the single read port. The ceiling is stated, and the
       five-times-share test runs with the other streams at their full shares.
     - ``top_share``
   * - R12
     - The reduced layout build turns arrays under 4,096 bits into about 93,000 flops.
     - Serious
     - Arrays over 4,096 bits are RAM wrappers organized wide enough to reach that
       size. ``make pnr`` goes unit by unit if the reduced build is over 40,000 cells.
     - ``make pnr``, ``make synth``
   * - R13
     - Dividing the determinant once by L^2 favours L = 21 over L = 15.
     - Minor
     - Each of Dxx, Dyy and Dxy is normalized by L^2.
     - ``fe_blobs_single``
   * - R14
     - A consumer index write meant for the old ring lands on the new one.
     - Minor
     - See S1.
     - ``wr_ring_switch``
   * - R15
     - The formal proof of accounting stops at dispatch.
     - Minor
     - An end-to-end ledger check in simulation: admitted equals emitted plus dropped
       by reason plus in flight.
     - ``sched_basic``, ``top_accounting``
   * - R16
     - At W = 64 and s0 = 2 the deadline slack is mostly used by the service time.
     - Minor
     - The line period sets the bound. Share and utilization targets are measured at
       320 pixels or wider, and 64-pixel tests set a realistic line period.
     - ``top_share``
   * - S1
     - Stream 2 is re-armed with the consumer at 500 and the producer at 540. The switch
       of output settings zeroes both indices, so 40 records look consumed, and a late
       consumer write of 540 lands on the new ring.
     - Serious
     - Indices keep running when ring base and size are unchanged. Otherwise the old
       ring's final producer index is kept, and a consumer write carries the ring
       epoch and is ignored when it is stale.
     - ``wr_ring_switch``
   * - S2
     - At pi/4, v = 100.8 needs Haar row 118 = floor(v) + 18 for bilinear reads, one
       more than the plan's window.
     - Serious
     - Window rows are floor((v - 16.27)) to floor((v + 16.27)) + 1, used for readiness,
       deadlines and the model.
     - ``msr_deadline``, ``desc_angles``
   * - S3
     - A backlogged stream blocked by a store claim has its virtual time raised when it
       becomes eligible again and gets one dispatch in seven instead of one in four.
     - Serious
     - Virtual time is raised only after a stream had no window-ready point queued,
       never while claims, busy engines or credits block it.
     - ``sched_claim_share``
   * - S4
     - Oldest-first detector scheduling makes a narrow stream with a short line period
       wait behind three full-width rows, and its window is overwritten.
     - Serious
     - See the front-end specification: rows are scheduled by the time left before
       their window is overwritten.
     - ``fe_narrow_blocking``
   * - S5
     - The end-of-frame Haar flush retires a row about 1,080 cycles after a dispatch
       that counted a full row period.
     - Serious
     - The deadline check gives up to three rows per frame boundary no time.
     - ``msr_deadline_eof``, ``sched_deadline``

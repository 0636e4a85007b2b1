Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and
got only the requirements and the plan. They worked concrete cases through it and
reported faults they could show. Later reviews of the plan added the cases marked S.
Each row gives the failing case, its severity, the fix (in the design, or proposed
where the row is not yet covered), and the test or run that covers it. A covering test
named here that does not pass yet is listed in the known issues.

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
     - Rows are found by sequence number and slots carry the frame tag. End of frame
       publishes the actual last row, and in a cut frame the rows past it are reported
       lost, so the point is dropped as ``ROW_LOST``.
     - ``msr_trunc``, ``msr_cut``, ``top_cut_frames``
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
     - ``sched_basic``, ``top_accounting``, ``wr prove`` (the writer's part)
   * - R16
     - At W = 64 and s0 = 2 the deadline slack is mostly used by the service time.
     - Minor
     - The line period sets the bound, and 64-pixel tests set a realistic line period.
       The utilization target is measured on 320-pixel frames and on 128- and 64-pixel
       frames, where it is missed (Known issues).
     - ``top_share``, ``top_share_small``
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
   * - S6
     - Stream k has weight 1 and streams j1 to j3 have weight 40, all 1280x800 at
       90 fps and well within their shares. While the j streams have no ready head, k
       is dispatched nine times, which leaves every j at the credit floor, 589,824
       below k. Each j then wins 361 decisions in a row on its own engine, so the next
       scale-0 point of k waits 1,083 decisions (about 210,000 cycles) while its
       deadline leaves it 157,000, and it is dropped as ``DEADLINE``. With weights 1
       and 15 at the capacity line period of 2,624 cycles the wait is 408 decisions
       (79,000 cycles) against 77,000.
     - Serious
     - A stream banks up to eight of its own points. The floor of stream j is
       ``V - CREDIT_POINTS * inc(w_j)``, and the wait bound is
       ``floor(c_k / inc(w_j)) + CREDIT_POINTS + 1``, which is 49 per stream here
       (147 decisions). The checker and both formal harnesses use the new bound.
     - ``sched_bank_weights``
   * - S7
     - Stream k of weight 1 is dispatched at ``V`` and leaves with
       ``vt[k] = V + 65,536``, and then its output epoch moves to weight 15. Stream j
       of weight 15 sits at the floor ``V - 524,288`` and wins 136 contested decisions
       in a row on one engine. ``a_wait_bound`` restarts its count at the weight
       change and allows ``n(15, 15)`` = 122, so it fires on a scheduler that follows
       the dispatch specification.
     - Minor
     - The bound takes ``c_k``, the larger of ``inc(w_k)`` and the increment k was last
       charged, which gives 24 here with the bank of S6. The checker already kept the
       largest increment since the stream's last dispatch, so the fault was in the
       specification, which now states the bound with ``c_k``.
     - ``sched_weight_raise``
   * - S8
     - Software stops a stream by arming a set with ``ENABLE`` = 0. The arm is taken
       and ``in_epoch`` moves on, but a disabled frame sends no token, so no start of
       frame with the new epoch reaches ``bs_adm`` and ``out_epoch`` never follows.
       ``arm_pending`` stays low from then on, and the ``ARM`` that enables the stream
       again is never taken. Only a reset of the whole block recovers it.
     - Serious
     - A disabled frame that starts a new epoch, which is one that took an arm, sends
       an epoch-only start token (``epoch_only`` in the frame token). The detector
       passes it on without opening a frame, admission sets only its context epoch and
       reports it as ``sof``, and the ledger moves ``out_epoch`` on it as usual. No
       frame, threshold update or statistic is counted for it, and the store does not
       see it. The scheduler and the register file are unchanged.
     - ``top_rearm_disabled``
   * - S9
     - At ``s0`` = 2, H = 800 and a 5,300-cycle line period, a head with
       ``R = last_seq + 4`` is still queued when the lower margin row completes 13
       cycles after the end of frame. Its own frame end still counts in ``b`` until
       ``N = last_seq + 2``, although the three fast rows have passed, so ``rows`` is
       0 and the head is dropped as ``DEADLINE``. Its top slot is retired at line 7 of
       the next frame, about 46,000 cycles later. At ``N = last_seq + 3`` the same head
       gets ``T`` = 10,600, so ``T`` does grow while a head waits.
     - Minor
     - ``E`` is the frame's last row, ``fbase + nrows - 1`` while the frame is open. Of
       its fast rows ``E - 1`` to ``E + 1``, the count takes only those above ``N`` and
       at most ``R + 1``, so the own end is counted only while ``N <= E``, and ``rows``
       stays 3 in this case until the next frame's rows arrive.
     - ``sched_frame_end``
   * - S10
     - At ``s0`` = 2, W = 1280 and a 1,280-cycle line period, a ``tuser`` at line 201
       cuts the frame to ``Rf`` = 100. A point at pi/4 with Haar rows 50 to 83 is
       dispatched with ``T`` = 1,660, 900 cycles after Haar row 98 completed, and its
       descriptor starts 420 cycles later. The end of frame passes Haar rows 99 and
       100 about 390 cycles after the dispatch and retires row 50 first, so the point
       is dropped as ``ROW_LOST``. The store specification says that only points
       whose window reaches past the cut are affected.
     - Minor
     - None in the dispatch or the store, because the next frame's rows are written as
       its lines arrive, and a cut frame is outside the ingress contract. The store
       specification states that the contract holds for a cut frame with its ``Rf`` rows
       in place of R, so only a point dispatched less than ``FAST_ROWS`` row periods
       ahead of its deadline can be lost, and the unit model checks exactly that.
     - ``msr_cut_deadline``
   * - S11
     - At ``MAX_WIDTH`` = 1280 and s0 = 2, a frame cut by an early ``tuser`` needs 640
       cycles to replay its last row (C = 640) and closes at cycle +655. The next frame
       is 64 pixels wide at a 64-cycle line period, and its first sampled line starts
       Haar row -1 at cycle +67. The store stopped the replay for a next frame narrower
       than C + 24, so the cut frame's last row was reported lost. A next frame cut
       again at its line 2 ended at cycle +129, during the replay, and took the cut
       frame's closure, so the cut frame was never closed and its points that waited
       for the closure were dropped at their deadline. The same holds at s0 = 3 to 5
       (first sampled line at +131, +195 and +259 against closures at +442, +335 and
       +271) and at 320 pixels at s0 = 2 (+67 against +175).
     - Serious
     - A replay always runs to its end. The next frame's Haar events and frame ends wait
       in a queue in front of the Haar producer (``bs_msr_hold``) while the Haar side
       replays and closes, and leave in order once it is free, so every cut frame is
       closed ``C + 15`` cycles after its end when nothing waits before it. The SII end
       rows pass at +14 for every frame. The queue holds 165 events of the 64-pixel case
       and at most 167 of any next-frame width at s0 = 2 and 1280 pixels, out of 256.
       The held Haar rows start in a burst once the queue drains, which the store
       specification adds to the cut frame's fast rows.
     - ``msr_cut_next``, ``msr_cut_burst``, ``msr_cut``, ``msr_trunc``
   * - S12
     - A frame that starts a new epoch reaches ``bs_adm`` from a backlog in the
       suppression queue: its start token, 14 candidates back to back and its end token.
       The grid derivation holds the end token 10 cycles in the holding queue, so the
       threshold update lands 17 cycles after the token arrives. ``bs_nms`` resumed after
       its 12 quiet cycles, so the next frame's first candidates were compared with the
       old threshold (5000 where the loop gave 4814), and a maximum at 4815 was lost.
     - Serious
     - After an end token of frame f, the suppression queue stays stopped until
       ``th.frame`` of that stream reads f + 1, which ``bs_adm`` sets with the new
       threshold. The outputs are then quiet for 34 to 44 cycles after an end token.
     - ``fe_threshold_backlog``, ``fe_threshold_late``, ``top_threshold_epoch``,
       ``top_threshold_cut``
   * - S13
     - A line runs past ``WIDTH`` without ``tlast``, and on the beat that ends it the
       next beat already carries ``tuser`` before ``HEIGHT`` lines. Both faults fall on
       one beat, and one ingress error was counted where two separate events count two.
     - Minor
     - The second error of a beat is held and reported in the next cycle, so
       ``STAT_INGRESS_ERR`` counts both.
     - ``top_ingress_joined``, ``fe_ingress_errors``
   * - S14
     - Writes stall (``wready`` low) for six frame times over nine 32-line frames. The
       ledger counts by 2-bit frame tag, so frame f + 4 ends while records of frame f
       are still held, and the single pending flag per tag took both ends as one.
       ``STAT_FRAMES`` stopped at 7 of 9 with every point resolved.
     - Serious
     - Each tag counts its waiting ends, and each is reported once the shared count is
       0. The earlier frame can be reported late, and none is lost.
     - ``top_ledger_stall``
   * - S15
     - At ``MAX_WIDTH`` = 1280 and s0 = 2, a full-width frame is cut and replays its last
       row for 640 cycles. During the replay three frames of two beats end, then a
       64-pixel frame cut at its line 6, and 2 cycles later another frame of two beats.
       The fourth waiting end stops the replay, and the last end took the place of the
       64-pixel frame's end, so that frame was never closed. Its points waited for rows
       that never came, and with no further input neither they nor its frame done were
       ever resolved. The full-width frame's closure came after the 64-pixel frame, with
       the same tag, had started, and was written into that frame's entry.
     - Serious
     - The displaced frame is closed at once with its own last row. It is not replayed,
       so its flushed row reads as lost, and its points are dropped as ``ROW_LOST`` once
       the displacing end's rows pass. A closure that comes after a later frame with the
       same tag has started leaves the frame table as it is.
     - ``msr_cut_displace``, ``msr_cut_displace_drain``, ``msr_cut_fill``,
       ``msr_cut_overfill``, ``msr_cut_refuse``, ``top_cut_displace_store``,
       ``top_cut_displace_events``
   * - S16
     - A 1280-pixel frame is cut at line 60, and five frames of a few beats start while
       the detector still has its rows 35 to 49 to do. The cut frame's end token waits in
       the detector's four-place token queue, and the short frames bring two tokens each,
       so the fifth token overruns the queue. The cut frame's remaining candidates never
       reached admission, and the stream reported no frame done after it while the other
       streams went on.
     - Serious
     - The ingress counts the tokens it has sent and the detector has not popped, and
       refuses a frame with one ingress error while its two tokens would not fit. The
       first short frame is taken and the other four are refused.
     - ``top_cut_displaced``, ``fe_refuse_short``, ``fe_refuse_disabled``

Previous-frame matching was reviewed in the same way before its design work, by a
reviewer who got the requirements, the whole plan and the interface specification. The
rows marked M are that review's findings, and each changed the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - ``MAX_PTS`` 2500 with a circular table of 4,096 entries per stream. Frame n - 1
       stays until frame n's last query, so frame 0 stores 2,500, frame 1 only 1,596,
       and every other frame loses a third of its keypoints. At the block's full rate no
       record is ever matched.
     - Serious
     - Three frame regions of ``MATCH_PTS`` (2560) per stream, taken in turn. A frame
       stores its first ``MATCH_PTS`` committed records, and the rest get no entry, are
       counted, and flag the next frame's entries ``PREV_CUT``.
     - ``match_cut``, ``match_cut_interleave``, ``top_match_over_pts``
   * - M2
     - ``GRID`` 1x1, k = 6, 200 keypoints of frame n - 1 in one bucket. With registered
       RAM outputs a link is usable two cycles after its read, so 128 visits on one list
       take 272 cycles, above 144 and above the pool's 214.
     - Serious
     - Two interleaved chains per bucket: links point two entries ahead and the head
       holds the two newest entries and the count, so the walk alternates the chains at
       one visit per clock and moves to the next bucket without a gap. ``VISIT_MAX`` is 1
       to 128.
     - ``match_engine_one_bucket``, ``match_one_bucket``, ``top_match_capped``,
       ``top_perf_engine_match``, ``top_perf_pool_match``
   * - M3
     - Run 1 leaves the head of (region 0, bucket b) at entry 37. After reset, frame 0 of
       run 2 has nothing in b, and a query of frame 1 walks entry 37, now a record of
       frame 1, possibly itself: distance 0, a false match. The same happens from random
       RAM contents and after 65,536 frames.
     - Serious
     - Every region's heads are cleared after reset, and a region's heads are cleared
       again when it is released, before it takes an insert.
     - ``match_table_reset``, ``match_reset``, ``match_reset_small``,
       ``match_table_wrap``, ``top_match_halt_reset``
   * - M4
     - With a circular table nearly full, record X of frame n + 1 is stored or not
       depending on whether frame n - 1 was released before X committed, which depends
       on the other streams' queries. Ring order is the same either way, so no model can
       predict the entries.
     - Serious
     - A frame takes a free region and stores by ring order alone. A frame that finds
       no region free waits in the pending queue, and the writer holds the stream's
       records while its pending places are used, so no overflow occurs.
     - ``match_table_interleave``, ``match_interleave``, ``match_table_overload``,
       ``top_match_interleave``
   * - M5
     - Frames n - 1 and n interleave. The last record of n - 1, in bucket b, commits at t
       and frame done follows at t + 1. A waiting query of n reads b's head at t + 2, but
       the insert's head write lands at t + 3, so the newest keypoint of n - 1 in b is
       missed.
     - Serious
     - A frame done is taken only after every record of the frame committed before it
       has passed the insert pipeline, head write included, so a frame is complete for
       matching only after its last insert has landed.
     - ``match_table_interleave``, ``match_done_race``, ``top_match_interleave``
   * - M6
     - ``MATCH_DONE`` defined by a frame's last entry never comes for a frame without
       records.
     - Minor
     - ``MATCH_DONE`` follows the frame done once the entries of every record committed
       before it have been written or dropped, also with none.
     - ``match_table_empty``, ``top_match_prev_empty``
   * - M7
     - If queries stopped by ``HALT`` held ``IDLE`` low, the reset procedure would hang.
     - Minor
     - Held and waiting queries do not hold ``IDLE`` low, and reset loses them.
     - ``match_table_halt``, ``match_halt``, ``top_match_halt_reset``
   * - M8
     - The plan said records never wait, but new output settings wait for the old
       settings' entries.
     - Minor
     - Stated in the interface specification. The wait has no bound in cycles, because
       entries are writes that the interconnect may stall. The block's own part is
       ``VISIT_MAX`` + 16 cycles for each query waiting when the old settings' last
       record commits, plus one region clear for each frame waiting for a region.
     - ``top_match_width_change``, ``match_epochs``, ``top_match_write_stall``

Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan added cases S1 to S5, cases V1 to V4 concern stochastic mode and cases
T1 to T4 tree drafts. Every
case below changed the design, and each row names the test or run that covers
it. "Not yet covered" means no test in the
suite exercises the case yet.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - LD holds a KV load, signalled at completion, then a weight stream
       signalled at issue. The early signal lets Q.K^T issue before its K data
       lands and read the previous layer's K.
     - high
     - Streams pair with their matmul in hardware, in program order, behind
       the ring watermark. Counters are signalled only at completion and every
       queue posts completions in program order.
     - ``tb_fn_sched`` (stream pairing, completions in order), ``tb_fn_dma`` and ``tb_fn_tensor`` (landed watermark)
   * - R2
     - A verify at P = 100 with n = 8, C = 64 and W = 48 loads [60, 108) but
       token 100 needs [53, 100]. Softmax lanes and P.V groups keyed to the
       tile start also round differently from target-only decoding.
     - high
     - Stream [max(F, P - W + 1), P + n), at most C - 9 slots. Softmax partial
       sums keyed to absolute position and P.V as one INT32 group over the
       window, so results do not depend on the step's shape.
     - ``tb_fn_npu_decode_kv64`` (eight-token steps with windows of C - 9
       slots, a window that wraps the ring), ``tb_fn_npu_decode_long_kv64``
   * - R3
     - A 14,336 to 4,096 down projection needs 896 KB per 128-row tile
       against a 256 KB WB half. One instruction waits on its own release, and
       split instructions let a draft matmul overwrite the target's partial
       sums.
     - high
     - One matmul per matrix consumes the WB ring and releases each half as
       its read pointer leaves it. No partial sum crosses instructions.
     - ``tb_fn_npu_decode`` (the 946 KB gate and up stream in one MATMUL)
   * - R4
     - Target and draft LM-head tiles interleave on the tensor engine and
       drain into one running maximum, so a draft logit can win a target
       position.
     - high
     - One argmax state per context, selected by the context carried with the
       drain.
     - ``tb_fn_spec_argmax`` (both contexts interleaved), ``tb_fn_npu_decode``
       (target LM head through the drain, context 0 only),
       ``tb_fn_npu_parallel_vq`` (both LM heads on the shared engine, every
       draft accepted)
   * - R5
     - After a fault, a mid-step squash, a sequential all-accept, a switch
       from target-only mode or a draft model switch, the draft's length counts
       slots it never wrote.
     - high
     - Draft valid length is the smaller of the committed length and the end
       of the last retired draft input. Catch-up steps replay committed
       tokens. A model switch sets the window floor to Lt - W.
     - ``tb_fn_spec`` (catch-up steps), ``tb_fn_spec_mode_change`` (clamp at a
       rejection, return from target-only mode), and at the top level the KV
       monitor of ``tb_fn_npu_parallel_random`` (clamps and mid-step
       squashes), ``tb_fn_npu_axi_error_draft_read`` and
       ``tb_fn_npu_axi_error_draft_write`` (restart after a fault),
       ``tb_fn_npu_random_changes`` (switches from target-only mode and of the
       draft model, with the window floor of every switch)
   * - R6
     - A K append returns SLVERR after the controller committed, a stale
       burst's SLVERR aborts the healthy restarted step, and a squash and a
       fault in one cycle start two restarts.
     - high
     - END retires only with every write acknowledged and every counter zero.
       Commit follows END and the history write's OKAY. Errors carry their
       epoch, old-epoch errors are only logged, and aborts merge in the
       scheduler.
     - ``tb_fn_npu_decode`` (every commit after the target's END and the
       history write's OKAY, in clean runs), every top-level test (CTX_STATUS
       read by the host after each END and squash done, every counter zero and
       every queue empty),
       ``tb_fn_npu_sq05_store_slverr``, ``tb_fn_npu_sq03_stale_error``,
       ``tb_fn_npu_sq03_merge``, ``tb_fn_npu_axi_error_draft_write`` (SLVERR
       on a KV append while the target verifies),
       ``tb_fn_npu_reject0_inflight`` (a rejection at position 0 with the
       draft's KV writes and NMS reads outstanding at the squash request: no
       write of the squashed step on the port after the restarted step's
       first issue, the restarted step's appends and draft token against the
       model) and ``tb_fn_npu_restart_target`` (no write of a squashed step
       answered after the restart, checked by the port monitor),
       ``tb_fn_npu_random_changes`` (SLVERR on both contexts among squashes),
       ``tb_fn_npu_fault_at_abort`` (decode faults swept across the first
       cycles of a host abort, one abort and cause 13 recorded) and
       ``tb_fn_sched_squash_fault`` (a decode fault in the squash's cycle
       leaves the scheduler with the squashed epoch)
   * - R7
     - A new draft program base either mixes old and new instructions in one
       step or makes the restart wait for a 16 KB program load.
     - medium
     - Two program banks per context. A new program loads into the idle bank
       and takes effect at the first launch after the load completes. A
       loaded program still waiting for its launch keeps its bank, so a
       program armed between START and the first launch loads into the other.
     - ``tb_fn_sched`` (program reload during a step, a second load while a
       loaded bank waits for its launch), ``tb_fn_npu_sq04_prog_load``,
       ``tb_fn_npu_reg_write_layer`` (no draft step mixes the two programs),
       ``tb_fn_npu_switch_first_launch`` (a draft switch armed before and in
       the cycle of the draft's first launch)
   * - R8
     - Re-arming to change a rotation overlap copies a stale seed length over
       the running KV length, and an arm during layer 1 moves the KV base at
       layer 2.
     - high
     - The controller owns the running KV length. Arming takes only fields
       written since the last arm, KV and rotation fields copy at step start,
       a pending bit is readable and shadow writes while pending get SLVERR.
     - ``tb_fn_regs`` (arming classes, pending, SLVERR, KV_SEED_LEN refused while running), ``tb_fn_spec`` (KV length starts from the seed)
   * - R9
     - Both DMA lanes and two tensor read lanes walk one 8-bank WB half. Bank
       collisions cost about 0.1 beats per cycle and the verify layer falls to
       about 82% MAC busy.
     - high
     - DMA writes have priority with a skid buffer, 16 banks per WB half, and
       the tensor reads ahead into a weight FIFO at up to 128 B per cycle.
     - ``tb_fn_dma`` (2 MB stream at 57.6 B per cycle while it flows),
       ``tb_fn_npu_perf_verify_layer`` (85.7% MAC busy)
   * - R10
     - For a 768-channel block, 1/sqrt(768) in FP16 has a relative error of
       3.5e-4 (-69.1 dB), and overlapped channels are scaled twice (-63 dB).
     - high
     - Normalization is an exact power-of-two shift times an FP32 residual
       factor, with block floating-point mantissas of at least 18 bits plus
       growth bits.
     - ``tb_fn_rot`` (blocks of 2^6 x 12 and 2^5 x 28 among others, worst
       104.4 dB), ``tb_fn_npu_rotate_overlap`` and
       ``tb_fn_npu_rotate_overlap_m5`` (uneven overlaps at the top level,
       104.3 dB), and ``dv/model/tests`` for the model
   * - R11
     - One matmul per tile starts its NMS index fetch only at issue, so each
       tile pays a full NMS latency and the 1,024 x 1,024 draft layer reaches
       90% only below 52 cycles of latency.
     - high
     - One DLOAD per matrix prefetches codebooks and indices into a FIFO sized
       for 256 cycles of latency, and the next matrix's first codebooks load
       into the idle slot.
     - ``tb_fn_vqdec_rate`` (0.958 and 0.972 of full rate at spans 128 and
       1,024 with NMS latencies of 32 to 256 cycles) and
       ``tb_fn_npu_perf_draft_layer`` at the top level (0.936 with 8 tokens,
       0.948 with 1)
   * - R12
     - For an 8B model the FP32 gate and up outputs of 14,336 channels take
       896 KB, and one head's scores at C = 65,536 take 2 MB.
     - medium
     - C is at most 8,192, KV windows stream through the KVB, the FFN runs in
       slices of up to 3,584 channels, and the microarchitecture carries an
       allocation table.
     - one limit at a time with the other sizes reduced, each passing on
       seed 1 in ``make test-long``: ``tb_fn_npu_limit_kv8192`` (C = 8,192,
       ring wrapped from a seeded length of 8,188),
       ``tb_fn_npu_limit_ffn_slices`` (14,336-channel FFN in four 3,584-channel
       slices), ``tb_fn_npu_limit_rotate_14336`` (14,336 channels, 101.66 dB),
       ``tb_fn_npu_limit_argmax_131072`` (vocabulary 131,072 at eight
       positions) and ``tb_fn_npu_limit_depth7`` (depth 7, 21 of 21 drafts
       accepted). No run combines them in one 8B-sized model.
   * - R13
     - Per-lane codebooks of 4,096 bits for blocks of 4 rows by 1,024 columns
       cost one extra bit per weight and saturate the NMS port.
     - high
     - A block spans G lanes (1 to 32). Its codebook is read once and written
       into all G lane RAMs, 0.03 bits per weight at G = 32.
     - covered by ``tb_fn_vqdec``, which checks that a DLOAD reads each
       codebook beat exactly once and that CB_READS equals the codebooks, for
       G from 1 to 32
   * - S1
     - The draft's Q.K^T holds the tensor engine waiting for its KV stream,
       which sits in the DMA behind an 8 MB target weight stream that stopped
       on a full WB. The target's matmul would empty the WB but waits for the
       tensor engine.
     - high
     - The DMA holds one active LD instruction per context and interleaves
       bursts, each only when its ring has room. A matmul on a ring issues
       only after its paired stream has issued.
     - ``tb_fn_dma_s1`` (each context's loads finish while the other's
       stream waits on its full ring), ``tb_fn_npu_parallel_vq`` and
       ``tb_fn_npu_parallel_random`` (both contexts stream through the shared
       engines at the top level)
   * - S2
     - An ST instruction posts completion at its last write beat, the fabric
       holds the write, and the LD that waits on it reads stale KV slots.
     - high
     - A store completes, and signals its children, only after every write
       response has returned OKAY.
     - ``tb_fn_npu_sq05_store_load``, and in every decoding test the port
       monitor's check that no KV read overlaps an append without its response
   * - S3
     - A draft model switch armed while the old model runs applies the new
       layer sizes to the rest of the old step, or runs the old program with
       the new KV base.
     - high
     - An armed set that includes the program registers becomes active as a
       whole, layer sizes included, at the first launch after the new program
       has loaded.
     - ``tb_fn_regs`` (draft program switch), ``tb_fn_npu_reg_write_layer``
       (program, size and KV base armed together while the target runs),
       ``tb_fn_npu_switch_first_launch`` and ``tb_fn_npu_random_changes``
       (switches armed right after START, before and in the cycle of the
       draft's first launch, with the new model's appends against the model)
   * - S4
     - A rejection sets Lt to 101 while the draft has processed up to 107, the
       host then selects target-only mode until Lt reaches 107, and on return
       the draft's valid length is min(107, 107), so it attends to rejected
       entries 101 to 106.
     - high
     - The draft's valid length is a register that only retired draft steps
       raise and that every rejection or mismatch clamps to the new Lt.
     - ``tb_fn_spec_mode_change``, ``tb_fn_npu_random_changes`` (target-only
       mode and back at random, every draft read checked by the port monitor)
   * - S5
     - A squash bumps the draft's epoch while a background program load is
       half done. The load's remaining data is dropped and the bank is either
       never valid or valid with gaps.
     - high
     - Program fetches use their own client tag, exempt from epochs and from
       the squash's burst drop. A bank is valid only when every burst of its
       load returned OKAY.
     - ``tb_fn_npu_sq04_prog_load``, ``tb_fn_npu_random_changes`` (draft
       program loads across squashes)
   * - V1
     - A residual pass after a rejection evaluates the draft's distribution
       at the 1/T of the verify rather than that of the draft step. The same
       happens when the stochastic enable or the seed changes between a draft
       step and its verify, or between a faulted step and its retry, so the
       committed token is a sample of neither setting.
     - high
     - Coupled sampling: target and draft race with the same keyed noise, and
       a draft is accepted only when it equals the target's sample, so there
       is no residual. Seed, 1/T and the enable are run settings, written only
       while the run is stopped (SLVERR otherwise).
     - ``tb_fn_npu_stoch_settings`` (writes of each setting during the run,
       some during a verify, get SLVERR and read back unchanged, and the same
       writes are taken once stopped), ``tb_fn_npu_stoch_retry`` (SLVERR on
       a target weight read during a verify, the step retried, the stream
       equal to target-only sampling)
   * - V2
     - A catch-up step after a draft model switch overwrites a draft spill
       row, the draft's distribution kept for the residual, that a pending
       verify still needs.
     - high
     - No spill. With coupled sampling a verify needs only the draft tokens.
     - ``tb_fn_npu_stoch_switch_verify`` (the other draft model armed during
       verifies in adaptive parallel mode, the stream equal to target-only
       sampling)
   * - V3
     - A residual pass must finish before the restarted draft step can start,
       so the restart misses its 100 cycles. Skipping it makes the bonus
       token a sample of the wrong distribution and breaks the stream
       invariant.
     - high
     - Coupled sampling with shared keyed noise. The bonus token is the
       target's own sample, and the restart path is that of greedy mode.
     - ``tb_fn_npu_stoch_restart`` (held draft appends at a rejection, the
       restarted step against the last write response), and every stochastic
       top-level run compared bit for bit with target-only sampling of the
       model
   * - V4
     - An error on a draft spill store, written during the target's verify,
       faults the wrong context.
     - high
     - No spill stores. An AXI error still faults the context that owns the
       burst.
     - ``tb_fn_npu_stoch_axi_error_draft_write`` (SLVERR on a draft KV
       append while the target verifies in stochastic mode: only the draft
       faults, and the stream equals target-only sampling)
   * - T1
     - Parents [0, 1, 0, 3, 4, 5, 6] with the root at slot and position
       1000. The target accepts nodes 3, 4 and 5, so its KV length becomes
       1001 and the bonus sits at 1004. The draft is then parked and the run
       goes target-only: a step of the bonus at slot 1004 reads the rejected
       nodes 1 and 2 at slots 1001 and 1002 and node 3 computed at position
       1001. A host switch to sequential mode at depth 7 would need 11 lanes.
     - high
     - Pending tokens are target state in every mode. Every target step leads
       with the committed tokens past the target's KV length, and the next
       step's drafts are capped at 7 - r (chain depth min(k, 7 - r), tree
       trimmed to the nodes numbered at most 7 - r). Leaving tree mode keeps
       them, and the draft catches up from the root's slot + 1.
     - ``tb_fn_npu_tree_leave_target``, ``tb_fn_npu_tree_leave_seq7``,
       ``tb_fn_npu_tree_leave_parallel``, ``tb_fn_npu_tree_leave_park``,
       ``tb_fn_npu_tree_leave_switch`` (tree mode left with tokens pending,
       stream and counts equal to the model, rejected KV reads monitored),
       ``tb_fn_spec_tree_changes``, ``tb_fn_spec_tree_park``
   * - T2
     - Old root at 500, accepted path at 501 to 503, new root at 504 with
       B = 504. The lane at position 501 sees slots 502 and 503 appended in
       the same step, and those wrong draft entries stay below the draft's
       KV length, so acceptance drifts from the reference model.
     - medium
     - The level-0 step is a chain step (B = P, lower-triangular visibility,
       consecutive positions). B is the root's slot only from level 1 on.
     - ACCEPTED and REJECTED equal the model's counts exactly in every tree
       run with a deterministic mode (``tb_fn_npu_tree_deep_coarse``,
       ``tb_fn_npu_tree_random_shapes``, ``tb_fn_npu_tree_side_random``,
       ``tb_fn_npu_tree_figure_accept``), and ``tb_fn_spec_tree`` checks every
       launch's region
   * - T3
     - Nodes 1 to 4 are children of the root at slots R + 1 to R + 4, all at
       position R + 1. For the lane of a child of node 1, node 1's term and
       three zeros go into one partial sum in two consecutive cycles, and an
       add pipeline without an interlock drops node 1's term.
     - medium
     - For each lane a position contributes one term, its visible entry or
       zero, in position order. Region slots of one position are selected,
       never added to each other.
     - ``tb_fn_vec_region`` (regions with four slots of one position at two
       rows per cycle, bit-exact to the C model), ``tb_fn_npu_tree_wide_vq``
   * - T4
     - The host switches the draft model after the level-1 step. The level-2
       step of the new model attends to the old model's level-0 and level-1
       entries. The stream stays exact but acceptance is wrong.
     - low
     - Shape, mode and draft program are read at a tree's level-0 step and
       held until its verify retires.
     - ``tb_fn_npu_tree_switch_mid_tree``, ``tb_fn_npu_tree_shape_mid_tree``,
       ``tb_fn_npu_tree_run_cfg_mid_tree`` (changes written between level
       steps take effect at the next tree, counts equal to the model),
       ``tb_fn_spec_tree_switch``

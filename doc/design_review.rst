Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete failing
case. The plan was then fixed. A second reading of the plan produced the cases
in the second table. The last column names the tests or runs that cover each
case and what they check.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A burst hits page P in the micro-TLB in stage two in the cycle the last
       clear of a batch removes P. It would be counted in its epoch only in
       stage three, so the old epoch reads zero and P's invalidation completes
       before the burst issues to the old address.
     - high
     - The burst is counted in its epoch in the cycle of the read that gives its
       translation, and against its tag on the AW handshake.
     - pipeline model (make model); ATC unit test ``epochs``; top-level
       ``inv_hit_pipeline_sweep``, which moves a burst's 4 KiB page 0 to 20
       cycles after the burst's AW on s_axi and fails any write to the old
       frame after the invalidation completes; for the write path's source
       reads, which are counted the same way, ``write_inv_in_flight`` and
       ``write_random`` (read-write build), which fail any read of an old
       frame after the completion
   * - 2
     - cpl_va is translated at the start of a long request and the physical
       address kept. An invalidation of that page mid-request either waits for
       the whole request or the record goes to a stale address.
     - high
     - The early translation only checks and warms the ATC. The record is
       translated again when it is written, under the epoch rule.
     - every top-level test translates the record at completion;
       ``inv_record_page`` moves the record pages of four requests while their
       commands are in flight and checks that each record is written once at
       its new frame and never at the old one
   * - 3
     - A micro-TLB miss reads P from the SRAM, a probe clears P the next cycle,
       and the refill installs P after the clear. Later bursts hit the stale
       entry.
     - high
     - Any install whose read came before a covering clear is dropped, whether
       or not the epoch has moved.
     - pipeline model (make model); ATC unit test ``refill_race``, which
       remaps a page at eight cycle offsets after a miss on it and looks the
       page up again; top-level ``inv_refill_race``, which moves a page and
       invalidates its 64 KiB range from 6 cycles before to 5 cycles after
       its translation completion is offered
   * - 4
     - Tags held until the whole request completes: 32 requests of 256 KiB in
       4 KiB pages exhaust the 1,024 tags, and one 8 MiB request needs 2,048.
     - high
     - A tag is freed when its own command is done. The request slot is held
       until the request completes.
     - splitter unit tests ``split_request_over_1024_commands`` and
       ``split_32_concurrent_large_requests``; top-level tests
       ``request_over_1024_commands`` and ``concurrent_large_requests``
   * - 5
     - Requests waiting for page responses or for SQ space on a stalled drive
       hold every splitter slot, and all drives stop.
     - high
     - SQ space is reserved before a tag is taken, and a request that waits on
       anything but a translation moves to a wait list and frees its slot.
     - splitter unit test ``split_stalled_drive_wait_list``. For page
       requests, the splitter unit tests ``split_page_request_success``,
       ``split_page_request_failure``, ``split_page_request_credits`` and
       ``split_cpl_va_page_request`` run 200 requests with pages not present
       to completion. The top-level ``prq_*`` tests answer page requests after
       200 to 60,000 cycles, with a failure, or never. ``prq_credits_above_32`` keeps
       more than 16 groups outstanding at once, and
       ``prq_failure_mid_command`` checks that the drive keeps writing while a
       page request is open. ``page_request_others_go_on`` checks that two
       requests to the same drive, one behind on the same ring, complete while
       a request waits 8,000 cycles for its page response.
       ``page_request_waiters_fill`` holds 48 requests on all eight drives for
       their page responses, with 32 groups outstanding and the rest waiting
       for credit, and checks that 80 other requests on the same drives complete
       before the first response is sent.
   * - 6
     - Four small invalidation batches apply within one slow write's latency and
       the 2-bit epoch returns to the slow write's epoch.
     - high
     - The epoch never advances into an epoch whose counter is non-zero. New
       invalidations join the open batch until it can.
     - pipeline model (make model); ``epoch_advance`` in ``make formal``,
       which proves that the epoch moves only when asked, by one, and only
       into an epoch with no access counted; the ATC checker's assertion that
       the epoch does not move while the next epoch drains; top-level
       ``inv_long_b_latency``, in which m_mem answers every write
       after 3,000 cycles while 18 small invalidations arrive six at a time,
       40 to 80 cycles apart, with the ATC assertions bound and each
       invalidation within the agent's bound
   * - 7
     - 32 invalidations of 64 KiB need 18 probes each, over 1,000 cycles at one
       SRAM grant in two.
     - high
     - Only ranges of at most 4 KiB are probed (three probes). Everything else
       joins the sweep, 352 reads in the worst case.
     - top-level ``inv_32_in_flight``, which holds 32 itags outstanding at
       once under traffic (31 single pages and one 64 KiB sweep, then 32 single
       pages) and checks each against the agent's bound; ATS unit test
       ``inv_latency``, three rounds of 32 invalidations (31 probes and one
       sweep, then half sweeps, then all sweeps of up to 2^32 bytes), each
       within 1,000 cycles
   * - 8
     - At 800 ns translation latency an inbound burst that needs the agent waits
       longer than the 256-cycle staging limit and is replayed; evicting pinned
       ways made such misses common.
     - medium
     - A valid pinned way is never evicted, a cleared pinned entry is requested
       again at once, and the replay limit is a register.
     - ATC unit tests ``nopin`` and ``pinned_rerequest``; top-level
       ``throughput_cold``, which must reach 24 GB/s with one page in sixteen
       cold at 267-cycle translations, and ``throughput_invalidate``, which
       also moves one page in sixteen at its first burst and prints the rate
       and the replays without a rate check. ``throughput_invalidate`` runs
       with REPLAY_LIMIT 15, because seed 51 moves 13 pages of one request
       and each move costs a replay (Viborg-GDS test plan, section Known
       gaps).
   * - 9
     - One beat in and one beat out of staging per cycle needs two accesses on a
       one-port macro.
     - medium
     - Staging is organized so that one beat in and one out proceed every cycle
       from one-port macros without write masks.
     - inbound router unit tests ``staged_rate_128B`` and
       ``staged_rate_256B``, which stage every burst at full rate with fills
       after 50 to 200 cycles and fail if the W ready is low on 1% or
       more of the cycles with a W beat offered; top-level
       ``throughput_warm``, which must reach 28 GB/s with WREADY low while
       WVALID is high on under 1% of cycles
   * - 10
     - The 1,024 x 11-bit outstanding-write counters exceed 4,096 bits and get up
       to three updates in a cycle.
     - medium
     - The counters sit in a RAM wrapper and updates queue, because B responses
       are never refused.
     - the scoreboard of every top-level test, which fails a record whose AW
       does not follow the B of its request's last data write and data
       acknowledged after its record; ``random_traffic`` and
       ``random_traffic_backpressure``, which write data and records to both
       masters; ``throughput_warm``, which writes at full rate but to
       ``m_mem`` alone in its measured window, so it does not load both
       masters
   * - 11
     - A hung drive's hundred timed-out commands need Aborts, but the admin SQ
       holds eight and NVMe limits outstanding Aborts.
     - medium
     - Outstanding Aborts per drive are capped by a register, and an Abort that
       times out contains the drive.
     - top-level ``hung_drive_100_commands``, in which 100 commands hang, 1 to
       4 Aborts are placed, the drive is contained and every request ends
       DRIVE_CONTAINED while 40 requests on other drives complete;
       ``abort_limit``, in which no more than min(ACL + 1, 4) Aborts are
       outstanding for limits 1 and 7 and all 14 timed-out commands are
       aborted and replayed without containment
   * - 12
     - A way is invalidated and refilled, its pin count reset, and the old
       commands' unpins drive it below zero.
     - medium
     - Pin counts change only by pin and unpin.
     - ATC unit test ``pinned_rerequest``, which clears and refills a pinned
       entry and unpins the old pin afterwards; the ATC checker's assertions
       that no unpin meets a zero pin count and that no pin count wraps
   * - 13
     - A contained drive that was not dead writes into a tag reused after it is
       re-enabled.
     - medium
     - The driver resets the drive before re-enabling it. Until then its traffic
       is refused by requester ID.
     - top-level ``contained_drive_refused_and_reenabled``. After
       containment, data writes of the old commands, a CQ write, an SQ read
       and writes into tags that another drive now uses are all refused and
       counted. The drive is then reset and disabled, CONTAINED clears, and
       after the re-enable four new requests complete.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A miss for an address in a 2 MiB page is outstanding when a 4 KiB
       invalidation elsewhere in that 2 MiB region arrives. The miss's own page
       does not overlap it, so the miss is not marked stale, and the late 2 MiB
       completion installs a translation the invalidation covered.
     - high
     - An outstanding miss is marked stale when an invalidation overlaps the
       2 MiB-aligned region of its address.
     - message model (make model); ATC unit test ``case1_stale_region``
   * - 2
     - After a 2 MiB page is split, a re-request returns a 4 KiB page, and every
       waiter merged on the 2 MiB page is given it, including bursts outside it.
     - high
     - A completion releases only the waiters whose addresses lie in the
       returned page. The others are requested again at their own addresses.
     - message model (make model); ATC unit test ``case2_covered_waiters``
   * - 3
     - Staged bursts handed a translation by a completion that could not be
       installed (set full of pinned ways) are never counted in an epoch, so an
       invalidation of that page completes while they still drain.
     - high
     - A miss entry stays subject to invalidation until its last waiter leaves,
       and each waiter is counted in the current epoch when it takes the
       translation.
     - message model (make model); ATC unit test ``case3_walk_invalidate``
   * - 4
     - A contained drive's requests still waiting for SQ space never complete,
       hold ring credit and block quiescence.
     - medium
     - On containment, uncut ranges and pending replays of the drive are
       cancelled, and each request completes with DRIVE_CONTAINED once its
       submitted commands have drained.
     - top-level ``contained_drive_refused_and_reenabled``, in which a drive
       with SQ depth 8 is contained while one request of 40 commands mostly
       waits for SQ space; that request and 12 short ones each complete once
       with DRIVE_CONTAINED
   * - 5
     - A page is present but read-only. The hit without write permission starts a
       page request, the host grants write in place without an invalidation, and
       the retry hits the read-only entry again, forever.
     - medium
     - A hit without the needed permission is treated as a miss, and a
       completion with the permission replaces the entry.
     - message model (make model); ATC unit test ``case5_permission_upgrade``;
       top-level ``prq_permission_upgrade``, in which one page request makes a
       read-only page writable in place

Later findings
--------------

The cases below were found in the RTL after the reviews. Cases 1 to 7 and 11
to 16 are RTL defects, and their tests fail while the defect is present. Cases 8
to 10 are rules of the interface specification that the design did not keep and
that no small change can make it keep. The specification now states what the
block does, and each test checks that statement.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The clock-gate enables and ``qactive`` follow the input valids
       combinationally, so ``qactive`` may glitch, the path from a valid to a
       gate enable is untimed, and a port can take a transfer in the cycle its
       gate opens. A rise of ``qreqn`` during the ATC flush is not handled.
     - high
     - The enables and ``qactive`` come from flops, a valid opens the gates
       from the next edge, each input ready is low while the clock behind it is
       gated, and an early rise of ``qreqn`` returns the bridge to run.
     - ``power_wake_ports`` measures wake to transfer at all five wake ports,
       from idle gating and from a stop; ``power_wake_random`` under traffic;
       both check that ``qactive`` and the enables move only at edges and that
       no port opens at a closed gate. ``power_qreqn_early_rise`` raises
       ``qreqn`` before the answer, with and without the flush
   * - 2
     - A 2 MiB page is split while its command is in flight. The inbound
       waiter, whose size hint is 2 MiB, gets a 4 KiB completion and is
       answered not present, so the command replays.
     - medium
     - A completion carries its page size, and a waiter takes any returned page
       that holds its address.
     - ``atc_remap_2m_to_4k``: no replay and one request per 4 KiB page written,
       apart from a write that races the caching of its page's completion
   * - 3
     - An inbound lookup whose size hint is smaller than the cached page never
       hits, so every new 4 KiB page of a command asks the agent again.
     - low
     - A lookup that misses at its hint looks up the other page sizes.
     - ``atc_remap_4k_to_2m``: no request from the writes to the 2 MiB page
       that replaced eight held 4 KiB pages, beyond the eight re-requests of
       the held pages
   * - 4
     - A sweep marks an outstanding translation request stale each time it
       visits one of the three sets its completion can be installed in, so one
       invalidation can make a request be sent three more times and its staged
       writes time out.
     - medium
     - An invalidation marks a request at most once.
     - ATC unit test ``sweep_resend``, which answers a request between the
       sweep's visits to its three sets and fails if a page sent before the
       sweep is requested more than twice or one sent during it more than
       once. Pipeline model (make model), which checks that a sweep never
       marks a request, or a completion waiting for its install, sent after
       the sweep began. Its variants ``mark_sent_unowed`` and
       ``mark_done_unowed`` keep the earlier rules and fail that check.
       ``inv_latency_random`` is run but checks only chains of requests
       for a page that outlast the 256-cycle staging limit, and allows two
       requests plus two for each covering invalidation, so the chain of four
       from one invalidation passes. Its staging timeouts are printed, not
       failed
   * - 5
     - A write-path piece waits for room on both read ports before its lookup,
       so pieces waiting for a stalled ``m_up`` also hold pieces bound for HBM.
     - medium
     - A piece waits only for the queue of the port it is read from.
     - ``write_hbm_reads_m_up_stalled``: every HBM piece of the accepted reads
       is read while seven host pieces wait for ``m_up``, which fills its queue
       at the ports; it fails on the design before the fix, where no HBM piece
       is read. ``write_hbm_reads_m_up_stalled_limit``: with eight host pieces,
       the HBM pieces held behind them are read once ``m_up`` takes reads
       again
   * - 6
     - ``rst_n`` reaches the units without a flop and gates valids and readys
       in logic. Outputs such as ``s_axi_wready`` then depend on ``rst_n``
       combinationally and carry the port's input delay, and
       ``s_axil_awready`` rises in the same cycle as the reset input of its
       unit.
     - medium
     - ``rst_n`` is registered once at the block's port and again at the
       boundary of each unit. The ports are quiet from R4 until D2, reset ends
       at D2, and a unit whose clock is gated is reset at R4.
     - the harness's reset check and ``reset_quiet_a``, ``reset_irq_a``,
       ``reset_qchannel_a`` and ``clocks_run_in_reset_a`` in every top-level
       test; ``reset_idle``, ``reset_power_up``, ``reset_first_cycle_idle``,
       ``reset_first_cycle_traffic``, ``reset_offer_in_release``,
       ``reset_clocks_gated``, ``reset_minimum_length``,
       ``reset_page_groups_open``, ``reset_mid_traffic``,
       ``reset_mid_recovery``, ``inv_reset_outstanding``,
       ``power_reset_quiesced`` and, in the read-write build,
       ``write_reset_mid_transfer``. With the port register alone,
       ``example_descriptor`` and ``inv_reset_outstanding`` fail on
       ``s_axil_awready`` high in the cycle after D0
   * - 7
     - A buffer slot is held after its read's last beat until its descriptors
       have been checked, and reads were limited by the eight slots alone, so
       a fifth descriptor read could start while four were outstanding.
     - low
     - A registered count of reads from AR handshake to last beat holds the
       next read back at four, over all rings.
     - ``fetch_batches`` (seed 1101, both builds), which counts the reads of
       each ring and of both rings together; ring unit test ``batching``,
       which wants exactly four outstanding, and the checker's
       ``a_reads_limit`` in every ring unit test
   * - 8
     - A drive writes a command's data after posting its completion entry.
       The write is refused only once the bridge has checked the entry, which
       needs the CID from the entry's W beats and passes the CQ buffer, the
       completion queue and the request table. A write whose AW comes earlier
       is counted and lands. With nothing else queued, every AW up to 8 cycles
       after the entry's last beat was accepted in a sweep run once. Under
       load the check comes later.
     - low
     - None in the RTL. Refusing such a write at its AW would need the CIDs
       of entries not yet checked at the inbound decode, or AW admission held
       while any entry is in flight. A counted write holds the record until
       its B, so it lands before the record or not at all. The specification
       (Inbound access rules, Ordering) states this, the 9-cycle bound with
       nothing queued, and that a write arriving after the tag's next command
       is placed is taken as a write of that command.
     - ``data_after_cqe_refused`` (seed 1109, both builds): each write sent
       behind the entry, at its last beat or at its B lands once before the
       record or is refused and counted; a write whose AW comes 9 cycles
       after the last beat with nothing queued is refused; writes after the
       record are refused
   * - 9
     - A drive writes the same bytes of a live command three times. Each
       output burst takes a free AXI ID of its own, and the B on ``s_axi`` is
       sent at the last beat, so memory may apply the writes in any order. In
       five of six cases (seeds 1110, 1201 and 1203, ``m_mem`` and ``m_up``,
       read-only build) memory did not end with the third write's data.
     - low
     - None in the RTL. Keeping inbound order would need a compare of every
       new output burst against the addresses of all bursts outstanding on
       its master, or waiting for a B between the bursts of one command,
       which serializes every command's data. The specification (Ordering)
       now leaves the order free. Every forwarded byte still lands once at the
       address its translation gives.
     - ``same_address_writes_ordered`` (seed 1110, both builds): each of the
       three writes reaches memory exactly once, memory holds one of them, and
       the command's data then replaces it
   * - 10
     - Requests of one ring reach a drive's SQ out of ring order when their
       translations return out of order. The splitter translates up to 32
       entries at once, and a request that waits for a page request must hold
       back no other (Page requests).
     - low
     - None in the RTL. The specification (Ordering) keeps validation in ring
       order and leaves the order of submission free.
     - ``ring_order_one_drive`` (seed 1108, read-only build): each of 64
       commands is placed once and every record is right, and the commands
       placed ahead of an earlier request of their ring are reported;
       ``page_request_others_go_on``

   * - 11
     - A WRITE's 64 KiB source page is remapped as sixteen 4 KiB pages while
       the drive holds the command. Once a 4 KiB page is in the write path's
       micro-TLB, a piece of it is read from a page whose number takes bits
       [15:12] from the virtual address, as if the page were still 64 KiB, so
       the drive gets another page's bytes (another tenant's, where one is
       mapped there) with OKAY.
     - high
     - A micro-TLB hit gives the 4 KiB page of the piece, like an ATC answer,
       and the recorded page size is no longer applied to it.
     - read-write build ``write_split_64k_4k``, ``write_split_2m_4k``,
       ``write_split_2m_64k`` and ``write_split_other_tenant``, with every
       source read checked against the agent's page table
   * - 12
     - A contained drive is disabled in mid-lap of the tag scan. Its contained
       bit clears 1,270 to 1,910 cycles later, past the 1,100 of the
       specification, and if the driver enables the drive again before that,
       the bit never clears.
     - medium
     - Each drive counts its own lap of clean scan rows from the first cycle
       in which it is contained, disabled and without a command. Enabling the
       drive again does not stop the count. The bit clears at most 1,031
       cycles after the later of the disable and the drive's last command.
     - ``containment_release_at_last_end``,
       ``containment_release_after_idle``,
       ``containment_release_aborts_answered``,
       ``containment_reenable_past_bound`` and
       ``containment_reenable_early`` (both builds); recovery unit tests
       ``rcv_release_after_last_end``, ``rcv_release_idle``,
       ``rcv_release_aborts_answered`` and ``rcv_reenable_before_release``;
       checker property ``a_release_bound``
   * - 13
     - A completion address's page is paged out and invalidated after the
       check before the first command. When the record is due its
       translation is not present, no page request is sent, no record is
       written and the ring halts with RECORD_FAULT.
     - high
     - A record whose translation is not present sends a page request
       (read and write) through the ATS engine, which takes record page
       requests beside the splitter's and shares its groups and credits. The
       record waits without holding back other records and is translated
       again after a successful response. Only a failed page request or an
       error completion halts the ring.
     - ``record_page_request_success``, ``record_page_request_failure``,
       ``record_page_request_timeout``, ``record_page_request_others``,
       ``record_page_invalid_granted`` and ``record_page_invalid_refused``
       (both builds); completion unit tests ``record_page_directed`` and
       ``record_page_random``; ATS unit test ``prq_record_source``
   * - 14
     - A sweep's second stage clears a pinned way and marks it for a
       re-request while a fill of the same page is installed into that way
       through the same-page victim choice, which still sees the way valid.
       The way is then valid and marked, and the ATC checker fires under
       legal traffic. Once the pin drops, the way could go to another page
       and the re-request would ask for the wrong one.
     - medium
     - A fill write waits a cycle while invalidation work of its own set, or
       a global clear, is in the second stage, so the victim choice sees the
       clear and the mark.
     - read-write build ``atc_split_sweep_random`` (seeds 2005 and 2120);
       ATC unit test ``sweep_pinned_fill``; checker property that no way of a
       fill's set is both valid and marked
   * - 15
     - A contained drive is disabled and enabled again before its contained
       bit clears, and the driver submits an admin command through the
       mailbox at once. The entry is placed in the admin SQ and the doorbell
       written, the drive's read of it is refused, and the mailbox stays busy
       after the release until the drive is disabled again.
     - medium
     - A contained drive is taken as unreachable until its bit clears. A
       SUBMIT to a disabled or contained drive ends at once and sends
       nothing, a containment ends the mailbox command outstanding, the
       recovery unit drops an admin entry of a contained drive, and a
       completion for a mailbox that is not busy is discarded.
     - ``mailbox_contained_reenabled``, ``mailbox_ended_by_containment``,
       ``mailbox_contained_never_disabled`` and the changed
       ``contained_drive_refused_and_reenabled`` (both builds); register unit
       tests ``mailbox`` and ``containment``; recovery unit tests
       ``rcv_contained_abort_drop`` and ``rcv_contained_mailbox_drop``;
       checker properties ``a_mailbox_abandon`` and ``a_admin_sqe_enabled``
   * - 16
     - A drive is contained while one of its requests waits for a page
       response or a translation. The driver resets and disables the drive,
       the contained bit clears, and the answer arrives later. The splitter
       checked the live contained bit, so the part was placed in the SQ of the
       drive enabled again and completed SUCCESS, or, with the drive left
       disabled, waited for SQ space and never completed.
     - high
     - Each request has a cancelled flag in the splitter, set when its drive
       is contained after its validation and kept until its RID is reused,
       and every check of the contained bit also checks it. The recovery unit
       toggles a per-drive phase at each containment, which the ring front
       end samples at validation, so a request still queued for the splitter
       is caught as well.
     - ``contained_page_wait_reenabled``, ``contained_page_wait_disabled``,
       ``contained_translation_wait_reenabled``,
       ``contained_translation_wait_disabled`` and ``contained_segment_wait``
       (both builds); ``contained_replay_wait`` for the release waiting on a
       pending replay; splitter unit tests ``split_release_*`` (eight);
       checker property ``a_cancelled_no_commit``

Timing and layout cases
-----------------------

These cases held back timing or layout. Each was found in a synthesis or layout
run, and each fix is covered as listed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The write path's reorder buffer set its response flags from the memory
       port's returned ID in the same cycle, -38 ps in the read-write build.
     - medium
     - The fill results are registered and the flags are set a cycle later;
       the banks are still written in the fill cycle.
     - ``make synth`` (read-write); reorder buffer unit testbench;
       ``rob_order``, ``rob_fill`` and ``rob_progress`` in ``make formal``,
       with invariants over the new register; ``write_throughput``
   * - 2
     - An ATC install chose its victim with a pin taken in the same cycle by a
       second-stage probe, which put the tag compare before the SRAM enables,
       -31 ps in the read-only build.
     - medium
     - The install waits a cycle while a probe of its own set is in the second
       stage; only the waiter walk's pin is looked at in the victim choice.
     - ``make synth``; ATC unit testbench; ``inv_latency_random``,
       ``throughput_cold`` and ``inv_32_in_flight``
   * - 3
     - The ATC's epoch counters added the tag compare's counts in the same
       cycle, +15 ps in the read-write build.
     - low
     - The counts are registered before the adders, and the idle test and the
       count seen outside add them back.
     - ``epoch_count`` and ``epoch_advance`` in ``make formal``; ATC unit
       testbench; the invalidation tests
   * - 4
     - The submission engine compared the admin queue indices of the drive
       named by the recovery unit's queue head, -32 ps in the read-only build.
     - low
     - Each admin queue's fullness is a flop, formed from the next cycle's
       indices.
     - ``make synth``; submission unit testbench; the recovery top-level tests
   * - 5
     - Unit layouts timed their ports from an ideal clock against a clock tree
       of about 440 ps, so units took thousands of hold buffers (138,000 in the
       inbound router), and every unit carried all 9,184 configuration bits as
       pins.
     - medium
     - Ports of a unit laid out alone count from virtual clocks with the tree's
       insertion delay as source latency, and each unit takes its own view of
       the configuration channel.
     - ``make pnr-unit`` and ``make pnr-report`` on every unit of both builds
   * - 6
     - Units with register-file macros ended with router violations at the
       macros' M4 pins, where the views leave a strip free of obstruction.
     - medium
     - The layout reads copies of the register-file views with M4 obstructed
       to the edges, as the fakeram7 views are.
     - ``make pnr-unit`` on the seven units with register-file macros: no
       router violation
   * - 7
     - The ATC's checker asserted that no epoch advance is asked for while the
       next epoch drains, which the ATS engine does by design, and failed
       seed 1007 of ``inv_reset_outstanding``.
     - low
     - The checker asserts that the epoch does not move while the next epoch
       drains.
     - ``inv_reset_outstanding 1007``; ``epoch_advance`` in ``make formal``
   * - 8
     - The inbound counter picked one finished command among 1,024 from a
       summary of its 32 groups, and cleared the picked flag in the same
       cycle, -143 ps in the read-only build.
     - medium
     - The group is chosen a cycle ahead from the flags as they were and
       registered. A group emptied since then gives a cycle with no pick.
     - ``make synth`` (both builds meet); inbound unit tests ``fence`` and the
       random power-up tests; ``count_fence`` in ``make formal``, with the
       registered group bounded among its invariants; the top-level tests
   * - 9
     - The inbound router's layout at 40% utilization overflowed in global
       routing at the die's edge beside the generation RAMs.
     - medium
     - The inbound router is laid out at 32% utilization.
     - ``make pnr-unit`` and ``make pnr-equivalence-unit`` of ``vgd_inb`` in
       both builds
   * - 10
     - Reads that could pass the end of an array (the FIFO storage, the row
       select of the RAM wrappers, the write port's client arrays, the
       inbound counter's and staging buffer's per-source arrays, the
       splitter's wait lists) left unknown values in the RTL, so the
       equivalence checks of 19 routed units let the netlist take any value
       there.
     - medium
     - Every such read is guarded by its index's range or reads an array of
       2^n entries. The elaboration check accepts only the clock-gate
       warning, and every routed unit is checked with the netlist required
       to agree whatever an unknown value of the RTL holds.
     - ``make elab`` (both builds); ``make pnr-equivalence-unit`` of the 12
       units laid out on the scatter-gather list RTL, each equal under that
       rule (Synthesis, section Layout)
   * - 11
     - The SGL walker's decode picked a slot among 32 and selected its fields
       in one cycle (-2,202 ps read-only, -1,728 ps read-write), and a read
       port's round-robin pick ran into the address select (-72 ps
       read-only).
     - high
     - Both picks are registered and the selected fields are read a cycle
       later.
     - ``make synth-ro`` (+16 ps) and ``make synth-rw`` (+49 ps) of 3da66f0,
       after the beat scan also registers its geometry and the memory port
       gives the walker its own R ID register; walker unit tests, the walker
       proofs and the top-level SGL tests. The present RTL (5089167) misses in
       flat synthesis by -142 ps read-only in the walker's scan and -22 ps
       read-write in the ATC, listed among the known issues
   * - 12
     - Every unit port had 900 ps maximum and 50 ps minimum against virtual
       clocks at 440 ps and 210 ps, so the two ends of a path between units
       could take about 3,970 ps of the 3,000 ps period with both layouts met,
       and no layout checked hold between units at BC. Ports had no driver or
       load and the clock no uncertainty.
     - high
     - Port delays count from the clock at each unit's reset register. Each
       connection has one boundary, the reader's input delay, and the driver's
       output delay is the period plus a 60 ps skew budget less it, so both
       ends add up. Outputs hold 50 ps past the reference clock. Paths through
       a unit get boundaries from their synthesized delay. Ports have a
       ``BUFx2`` driver and 4 fF, and the clock 50 ps setup and 10 ps hold
       uncertainty.
     - ``make pnr-unit`` of all 22 units against the budgets (Synthesis,
       section Layout): 18 met, and ``vgd_inb``, the read-write ``vgd_atc`` and
       ``vgd_sub`` miss, listed among the known issues

Recovery and testbench cases
----------------------------

The first five cases below were found in the recovery unit and the completion
engine after their RTL was written, and their fixes are stated in the
Viborg-GDS interface specification (sections Admin mailbox, Completion queues,
Replay, Timeouts and Abort, and Containment). The last five are limits of the
top-level testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An Abort reaches the shared admin path after its drive was disabled,
       and waits there until the drive is enabled again. Mailbox entries and
       Aborts of every other drive wait behind it.
     - high
     - An entry whose drive is disabled is dropped, and disabling a drive ends
       its mailbox command. A dropped Abort counts as never answered, so the
       drive is contained.
     - top-level ``disabled_drive_abort_and_mailbox``, which fails on the
       design before the fix (a mailbox command of drive 1 does not finish)
   * - 2
     - A consumer of the recovery unit's events that takes them slowly stalls
       the timeout scan, so commands are found later than TIMEOUT + 1,100
       cycles.
     - medium
     - Finding a command (TIMEOUT_COUNT) no longer waits for its abort, and a
       command whose entry arrives before its abort ends by that entry.
     - top-level ``timeout_bound_events_stalled``, three stalls of the
       consumers at the ports, in which the recovery checker's
       ``found_while_events_wait_c`` was hit once; it passes on the design
       before the fix, as no stall tried held an event long enough to delay
       the scan past the bound; recovery unit test ``rcv_detection_stalled``
       fails on that design
   * - 3
     - Two drives meet a containment condition in the same cycle and only one
       event is reported.
     - medium
     - Containments are reported one per cycle, lowest drive first, each with
       its CONTAINED bit and EVENT_STATUS[7].
     - top-level ``containment_same_cycle_sweep``, which repeats each phase in
       which the recovery checker's ``contain_same_cycle_c`` sees two drives
       meet their conditions, with one CONTAINED read at each cycle around
       the meeting; it fails on the design before the fix (drives 2 and 5,
       with two fillers, rise in the same cycle); recovery unit test
       ``rcv_contain_same_cycle``
   * - 4
     - An abort reaches the completion engine in the cycle in which its
       command's last write is acknowledged. The abort is ignored, the inbound
       router's mark still replays the command, and past the limit the record
       says REPLAY_EXHAUSTED instead of TIMEOUT.
     - medium
     - An abort that arrives in or before the cycle the command becomes done
       counts, and a later one is ignored.
     - top-level ``abort_at_fence_completion_sweep``, which requires TIMEOUT at
       any release that the completion checker's ``abort_at_done_c`` sees meet
       the abort; none of its 45 releases met it, so it passes on the design
       before the fix (test plan, Known gaps); completion unit test
       ``abort_meets_fence`` fails on that design
   * - 5
     - A completion entry for a command already ended by containment is
       counted as a duplicate.
     - low
     - Such an entry is stale, even while the command's tag waits for its
       writes.
     - top-level ``stale_cqe_after_containment``, also with the W beats of
       each burst held until after the containment; it passes on the design
       before the fix, as a burst taken before the containment is handled as
       before it and a later one is refused, so the case is not seen at the
       ports (test plan, Known gaps); completion unit test
       ``contained_entry_stale`` fails on that design
   * - 6
     - The scoreboard had no prediction for FETCH_ERROR and RECORD_ERROR
       halts, so those tests checked them by hand and dropped the scoreboard.
     - low
     - The scoreboard predicts both halts from the error response at the
       master port, with the ring's IRQ_STATUS bit and group interrupt, and
       checks IRQ_STATUS reads.
     - ``halt_fetch_error`` and ``halt_record_error`` with the scoreboard
       attached; reference-model self-test cases for both halts
   * - 7
     - The drive models kept written blocks apart from the blocks READs
       return, so a READ of blocks a WRITE had just written was not checked.
     - medium
     - Each drive model has one block store, and the reference model predicts
       a READ from the blocks stored when it is predicted.
     - read-write build ``write_read_back_random`` (two seeds); reference-model
       self-test case for a written block
   * - 8
     - ``write_hbm_reads_m_up_stalled`` kept four host pieces waiting for a
       stalled ``m_up``. The design whose pieces waited for both read ports
       still read HBM pieces with up to six waiting, so the test passed on it.
       With HBM reads started first, the reads outstanding on ``s_axi`` left
       no room for more host pieces.
     - medium
     - The HBM commands are fetched first and their source reads held back,
       so that seven host pieces wait before any HBM read. A limit test adds
       an eighth.
     - read-write build ``write_hbm_reads_m_up_stalled``, which fails on the
       design before the port-wait fix, and
       ``write_hbm_reads_m_up_stalled_limit``
   * - 9
     - The wake cover points counted a valid at a port while any clock gate
       was closed, so a valid that found its own unit running counted as a
       wake.
     - low
     - Each wake point requires the clock of the unit behind its port to be
       closed, as in the table of the Power section of the specification.
     - ``power_wake_ports`` hits all five wake points; the wake from
       ``ats_tcpl`` is no longer a known shortfall
   * - 10
     - The top-level tests of same-cycle containment and of the completion
       entry after containment could not tell the designs before and after
       their fixes apart.
     - medium
     - Phases with a meeting are repeated with a CONTAINED read at each cycle
       around it, and the entry bursts are sent again with their W beats held
       past the containment.
     - ``containment_same_cycle_sweep`` fails on the design before its fix;
       ``stale_cqe_after_containment`` shows that the entry case is not
       reached at the ports (test plan, Known gaps)

Review of scatter-gather lists
------------------------------

The plan for scatter-gather lists was reviewed before its RTL was written by a
reviewer who had only the requirements and the plan, working ordinary traffic,
limits, errors and mode changes, and the budgets together. The budgets held once
the ATC port load was corrected to about one lookup in 215 cycles. The cases
below were shown, and the plan was fixed before design work.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A request needs 10 Data Blocks of a 32-descriptor segment. The walker
       reads beat 3, the length is reached at descriptor 10 and the slot is
       released. A request of another PASID and drive takes the slot, and the
       late beat 3 is written as its first beat, so it cuts commands to the
       first request's buffers.
     - high
     - A slot is released only once every segment read it issued has returned,
       and returns after the walk ended are discarded.
     - walker unit test ``late_beats`` (memory latencies of 300 to 1,200
       cycles, finishes at random points, each slot started again in the cycle
       it is freed); walker checker properties ``a_slot_free_flops`` and
       ``a_start_allowed`` (a slot with a lookup or read outstanding is never
       free or started); top-level ``sgl_late_beat_length``,
       ``sgl_late_beat_list_error``, ``sgl_late_beat_read_error`` and
       ``sgl_late_beat_containment``. The walker reads a beat only after the
       one before it has been decoded, so at the ports only the containment
       case ends a walk with reads in flight (test plan, SGL scenario tests)
   * - S2
     - An 8 KiB request's segment holds two 4 KiB Data Blocks and a Last
       Segment descriptor to an unmapped page. The walker passes the Last
       Segment on early, its page request fails, and a complete transfer ends
       with TRANSLATION_FAULT.
     - medium
     - The walker keeps a running total of decoded lengths per slot, and once
       it reaches the request's length it reads, checks and follows nothing
       more. A Segment is presented ahead of the data before it only when
       the total before it is below the length and every descriptor before it
       passes its rules.
     - top-level ``sgl_past_length`` (a broken descriptor, a Segment to an
       unmapped page and a segment on an unreadable page after the length,
       each SUCCESS), with the memory model failing any beat read past the
       length in every SGL test; walker unit test ``length_cut``
   * - S3
     - Drive 3 stops fetching SQEs. Forty SGL READs to it each take a walk slot
       and wait for SQ space, and SGL traffic to the seven healthy drives stops
       until drive 3 is contained.
     - medium
     - At most four slots are held for one drive, and a request over that
       waits in the splitter's slot list without a slot.
     - top-level ``sgl_stalled_drive`` (the other seven drives at 23.03 GB/s
       with drive 3 stalled, 20.38 GB/s without); walker unit test
       ``drive_cap``; splitter unit test ``split_sgl_slot_cap``
   * - S4
     - A replay that derived SLBA from the request's dst_va would send a wrong
       SLBA, because dst_va is the list's address, and the drive would return
       the wrong blocks into the Data Block with status SUCCESS.
     - medium
     - Every command's virtual base, length and SLBA are stored with its tag,
       and a replay takes them from there and never walks the list again.
     - top-level ``sgl_replay_staging_timeout``,
       ``sgl_replay_retryable_status`` and ``sgl_replay_timeout_abort`` on
       Data Blocks out of address order, each checking every LBA's bytes at
       its place
   * - S5
     - A 256-descriptor segment on a host page is consumed over about 300 µs.
       The page is migrated and invalidated after beat 2, the walker's lookup
       for beat 3 finds it not present, and the request ends with
       TRANSLATION_FAULT, although a data page in the same state would be
       requested and replayed.
     - medium
     - A walker lookup without read permission sends the page to the
       splitter's page-request path, and the request waits with its slot
       until the response. Only a failed page request ends it.
     - top-level ``sgl_segment_not_present_success`` (SUCCESS) and
       ``sgl_segment_not_present_fault`` (TRANSLATION_FAULT); walker unit test
       ``not_present``

# TOP-LEVEL TESTS
# Every top-level test runs on one of three shared builds of the testbench,
# so the design is compiled once per configuration.
TOP_SRC := dv/tb/imd_tb_if.sv dv/tb/imd_tb_cover_pkg.sv dv/tb/imd_tb_pkg.sv dv/tb/imd_tb_tests.sv \
  dv/tb/imd_tb_rm_check.sv dv/tb/imd_tb_cover.sv dv/tb/imd_tb_top.sv dv/top/imd_tb_offer_probe.sv \
  dv/model/imd_model.c dv/model/imd_model_dpi.c dv/model/imd_image.c dv/model/imd_walk.c \
  dv/model/imd_naive.c
TOP_ARGS := -CFLAGS -I$(CURDIR)/dv/model +incdir+dv/tb

# build name, file list, extra Verilator arguments. TOP_JOBS compiles these
# builds on more cores than the unit benches, because the first runs wait
# on them.
TOP_JOBS ?= $(JOBS)
define topbuild
$(BUILD)/$(1)/Vimd_tb_top: $(TOP_SRC) $(wildcard rtl/*.sv rtl/*.f dv/model/*.h dv/tb/imd_tb_tests_*.sv) | $(BUILD)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VSIM_BASE) --top-module imd_tb_top -Mdir $(BUILD)/$(1) $(TOP_ARGS) $(3) -f $(2) $(TOP_SRC) \
	  > $(BUILD)/$(1)/build.log 2>&1 && $(MAKE) -C $(BUILD)/$(1) -f Vimd_tb_top.mk -j $(TOP_JOBS) $(or $(TOP_MAKE_$(1)),$(VSIM_MAKE)) \
	  >> $(BUILD)/$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
endef

# test name, build name, seed, run arguments, wall-clock limit in seconds
define toptest
$(eval $(call vrun,$(1),$(2),Vimd_tb_top,$(if $(5),$(5),600),$(3),$(4)))
endef

# The full-size build tiles the arrays over the flop limit from the RAM macro
# models, as the layout does
MACRO_MODELS := dv/macros/fakeram_models.sv

# The narrow build runs one test of half a minute, so it is compiled at -O0
# as the unit benches are
TOP_MAKE_top_build_narrow := $(VSIM_MAKE_UNIT)

$(eval $(call topbuild,top_build_small,$(RTL_SMALL)))
$(eval $(call topbuild,top_build_full,$(RTL_FULL),+define+IMD_FAKERAM $(MACRO_MODELS)))
$(eval $(call topbuild,top_build_narrow,$(RTL_SMALL),+define+IMD_TB_NARROW))
$(BUILD)/top_build_full/Vimd_tb_top: $(MACRO_MODELS)

$(eval $(call toptest,top_single,top_build_small,1,+TEST=single))
$(eval $(call toptest,top_interleave,top_build_small,2,+TEST=interleave))
$(eval $(call toptest,top_span,top_build_small,3,+TEST=span))
$(eval $(call toptest,top_deep,top_build_small,4,+TEST=deep))
$(eval $(call toptest,top_gap,top_build_small,5,+TEST=gap))
$(eval $(call toptest,top_gap_settled,top_build_small,5,+TEST=gap +GAP_WAIT=100))
$(eval $(call toptest,top_zero_len,top_build_small,6,+TEST=zero_len))
$(eval $(call toptest,top_reopen,top_build_small,7,+TEST=reopen))
$(eval $(call toptest,top_stall,top_build_small,8,+TEST=stall))
$(eval $(call toptest,top_malformed,top_build_small,9,+TEST=malformed))
$(eval $(call toptest,top_loops,top_build_small,10,+TEST=loops))
$(eval $(call toptest,top_axi_err,top_build_small,11,+TEST=axi_err))
$(eval $(call toptest,top_rec_cap,top_build_small,12,+TEST=rec_cap))
$(eval $(call toptest,top_overlap,top_build_small,13,+TEST=overlap))
$(eval $(call toptest,top_slow_b,top_build_small,14,+TEST=slow_b))
$(eval $(call toptest,top_reset,top_build_small,15,+TEST=reset))
$(eval $(call toptest,top_long,top_build_small,16,+TEST=long))
$(eval $(call toptest,top_random_1,top_build_small,101,+TEST=random))
$(eval $(call toptest,top_random_2,top_build_small,202,+TEST=random))
$(eval $(call toptest,top_random_3,top_build_small,303,+TEST=random))
$(eval $(call toptest,top_full_smoke,top_build_full,17,+TEST=full_smoke))

# Image update
$(eval $(call toptest,top_swap,top_build_small,21,+TEST=swap))
$(eval $(call toptest,top_bridge_block,top_build_small,22,+TEST=bridge_block))
$(eval $(call toptest,top_bridge_slot,top_build_small,23,+TEST=bridge_slot))
$(eval $(call toptest,top_epoch_random,top_build_small,24,+TEST=epoch_random))
$(eval $(call toptest,top_attach,top_build_small,25,+TEST=attach))
$(eval $(call toptest,top_drain,top_build_small,26,+TEST=drain))
$(eval $(call toptest,top_migrate_err,top_build_small,27,+TEST=migrate_err))
$(eval $(call toptest,top_epoch_wrap,top_build_narrow,28,+TEST=epoch_wrap))

# Report path, admission, path-compressed nodes, counters and interrupts
$(eval $(call toptest,top_trunc,top_build_small,31,+TEST=trunc))
$(eval $(call toptest,top_stall_many,top_build_small,32,+TEST=stall_many))
$(eval $(call toptest,top_stall_shared,top_build_small,61,+TEST=stall_shared))
$(eval $(call toptest,top_overload,top_build_small,33,+TEST=overload))
$(eval $(call toptest,top_path,top_build_small,34,+TEST=path))
$(eval $(call toptest,top_path_loops,top_build_small,37,+TEST=path_loops))
$(eval $(call toptest,top_span_path,top_build_small,3,+TEST=span +PATHS))
$(eval $(call toptest,top_deep_path,top_build_small,4,+TEST=deep +PATHS))
$(eval $(call toptest,top_long_path,top_build_small,16,+TEST=long +PATHS))
$(eval $(call toptest,top_random_path,top_build_small,404,+TEST=random +PATHS))
$(eval $(call toptest,top_counters,top_build_small,35,+TEST=counters))
$(eval $(call toptest,top_irq,top_build_small,36,+TEST=irq))

# Resets, wraps and image commands for the cover points
$(eval $(call toptest,top_block_reset,top_build_small,51,+TEST=block_reset))
$(eval $(call toptest,top_tenant_reset,top_build_small,52,+TEST=tenant_reset))
# Another draw of the reset timing, on which a response of the failed ring
# also fell in the reset edge's cycle by chance
$(eval $(call toptest,top_tenant_reset_2,top_build_small,10,+TEST=tenant_reset))
$(eval $(call toptest,top_head_wrap,top_build_small,53,+TEST=head_wrap,1200))
$(eval $(call toptest,top_two_live,top_build_small,54,+TEST=two_live))
$(eval $(call toptest,top_refusals,top_build_small,55,+TEST=refusals))
$(eval $(call toptest,top_stall_flood,top_build_small,58,+TEST=stall_flood))
# Image format: malformed slots, two full images in one tenant, the reads
# of one byte, and the corner cases on images with leaves in path nodes
$(eval $(call toptest,top_bad_tag,top_build_small,51,+TEST=bad_tag))
$(eval $(call toptest,top_bad_run,top_build_small,52,+TEST=bad_run))
$(eval $(call toptest,top_bad_slot_deeper,top_build_small,53,+TEST=bad_slot_deeper))
$(eval $(call toptest,top_bad_slot_range,top_build_small,54,+TEST=bad_slot_range))
$(eval $(call toptest,top_bad_slot_kind,top_build_small,57,+TEST=bad_slot_kind))
$(eval $(call toptest,top_two_images,top_build_full,55,+TEST=two_images,1200))
$(eval $(call toptest,top_byte_reads,top_build_small,56,+TEST=byte_reads))
$(eval $(call toptest,top_overlap_image,top_build_small,13,+TEST=overlap_image))
$(eval $(call toptest,top_span_image,top_build_small,3,+TEST=span_image))
$(eval $(call toptest,top_deep_image,top_build_small,4,+TEST=deep_image))
$(eval $(call toptest,top_swap_image,top_build_small,21,+TEST=swap_image))
$(eval $(call toptest,top_path_loops_image,top_build_small,37,+TEST=path_loops_image))

# Performance at full size, each judged against its target
$(eval $(call toptest,top_throughput,top_build_full,41,+TEST=perf +PERF=throughput))
# Segments of 64 to 256 bytes
$(eval $(call toptest,top_throughput_short,top_build_full,41,+TEST=perf +PERF=throughput +SEG_MIN=64 +SEG_MAX=256))
$(eval $(call toptest,top_isolation_reads,top_build_full,42,+TEST=perf +PERF=isolation +ADVERSARY=reads))
$(eval $(call toptest,top_isolation_reads_unequal,top_build_full,43,+TEST=perf +PERF=isolation +ADVERSARY=reads +UNEQUAL))
$(eval $(call toptest,top_isolation_matches,top_build_full,44,+TEST=perf +PERF=isolation +ADVERSARY=matches))
$(eval $(call toptest,top_isolation_matches_unequal,top_build_full,45,+TEST=perf +PERF=isolation +ADVERSARY=matches +UNEQUAL))
# Each tenant on its own copy of a 300-pattern image, on which random text
# makes about 0.65 reads per byte
$(eval $(call toptest,top_isolation_reads_own,top_build_full,42,+TEST=perf +PERF=isolation +ADVERSARY=reads +OWN_IMAGES))
# A window of 100,000 cycles, so the reads not yet charged to the counters
# are small beside each share
$(eval $(call toptest,top_isolation_reads_long,top_build_full,42,+TEST=perf +PERF=isolation +ADVERSARY=reads +WINDOW=100000,1200))
$(eval $(call toptest,top_isolation_reads_unequal_long,top_build_full,43,+TEST=perf +PERF=isolation +ADVERSARY=reads +UNEQUAL +WINDOW=100000,1200))
# About 170,000 cycles each, because the 99th percentile needs 1,100 samples
$(eval $(call toptest,top_latency,top_build_full,46,+TEST=perf +PERF=latency,1200))
$(eval $(call toptest,top_latency_adversary,top_build_full,47,+TEST=perf +PERF=latency +ADVERSARY=reads,1200))

# Report path: truncation inside lists, failed and disabled rings, bridge
# pieces of migrating segments only
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: dv/tb/imd_tb_tests_report.sv
$(eval $(call toptest,top_trunc_lists,top_build_small,38,+TEST=trunc_lists))
$(eval $(call toptest,top_trunc_in_flight,top_build_small,62,+TEST=trunc_in_flight))
$(eval $(call toptest,top_ring_fail,top_build_small,39,+TEST=ring_fail))
$(eval $(call toptest,top_ring_fail_mid,top_build_small,40,+TEST=ring_fail_mid))
$(eval $(call toptest,top_bridge_pieces,top_build_small,29,+TEST=bridge_pieces))
$(eval $(call toptest,top_latency_ring_fail,top_build_full,48,+TEST=latency_ring_fail,1200))
# Reports dropped in bulk by a tenant reset, with exact counts
$(eval $(call toptest,top_tenant_reset_drops,top_build_small,58,+TEST=tenant_reset_drops))
# Resets of a stall-mode and a truncating tenant whose tails of before the
# reset stay in place while new segments match
$(eval $(call toptest,top_reset_old_tail,top_build_small,63,+TEST=reset_old_tail))
# Resets swept across the cycles in which the tenant's reports are offered
# to the report path
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_reset_offers.sv
$(eval $(call toptest,top_tenant_reset_offers,top_build_small,64,+TEST=reset_offers))
# A segment whose first beat comes before a tenant reset and its last after
# it, on a flow that an earlier segment opened
$(eval $(call toptest,top_tenant_reset_straddle_flow,top_build_small,65,+TEST=reset_straddle_flow))
# A tenant reset refused while a segment of the half it would move into is
# in flight, and the ring held after a reset until the tail is written
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_reset_hold.sv
$(eval $(call toptest,top_reset_gen_wrap,top_build_small,66,+TEST=reset_gen_wrap))
# The held segment at generation 0, whose own number the refused reset
# would give back
$(eval $(call toptest,top_reset_gen_wrap_0,top_build_small,68,+TEST=reset_gen_wrap +HELD_GEN=0))
$(eval $(call toptest,top_reset_tail_hold,top_build_small,67,+TEST=reset_tail_hold))
# A goto exactly one deeper into a bitmap node of depth 65
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_bad_deep.sv
$(eval $(call toptest,top_bad_deep_bitmap,top_build_small,69,+TEST=bad_deep_bitmap))
# Legal encodings that the image builder never writes, one kind per tenant
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_odd_fields.sv
$(eval $(call toptest,top_image_odd_fields,top_build_small,70,+TEST=image_odd_fields))
# The stream rate with TVALID high in every cycle, a refused member of
# 18,955 bytes and one of 65,600 before matching members of the same flow,
# and 73,728 reports of one segment dropped by a disabled ring
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_stream.sv dv/top/imd_tb_tests_long_member.sv dv/top/imd_tb_tests_count_exact.sv
$(eval $(call toptest,top_stream_rate,top_build_small,71,+TEST=stream_rate))
$(eval $(call toptest,top_stream_rate_full,top_build_full,71,+TEST=stream_rate))
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_stream_mixed.sv
# Whole-beat segments of 64 to 1,536 bytes at full rate
$(eval $(call toptest,top_stream_mixed,top_build_small,75,+TEST=stream_mixed))
$(eval $(call toptest,top_stream_mixed_full,top_build_full,75,+TEST=stream_mixed))
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_stream_drain.sv
# 64-byte segments at full rate while the tenant's old image drains
$(eval $(call toptest,top_stream_drain,top_build_small,76,+TEST=stream_drain))
$(eval $(call toptest,top_stream_drain_full,top_build_full,76,+TEST=stream_drain))
$(eval $(call toptest,top_long_member,top_build_small,72,+TEST=long_member))
$(eval $(call toptest,top_count_exact,top_build_small,73,+TEST=count_exact))
$(eval $(call toptest,top_count_exact_trunc,top_build_small,74,+TEST=count_exact +TRUNC))
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_iso_long.sv dv/top/imd_tb_tests_iso_feed.sv dv/top/imd_tb_tests_report_share.sv \
  dv/top/imd_tb_tests_throughput_random.sv
# Isolation beside an adversary whose pieces read about 40 list lines per
# byte and hold their contexts for tens of thousands of cycles
$(eval $(call toptest,top_isolation_long_pieces,top_build_full,71,+TEST=isolation_long))
$(eval $(call toptest,top_isolation_long_pieces_unequal,top_build_full,72,+TEST=isolation_long +UNEQUAL))
# The same tenants fed by one thread at the stream, which holds at most
# three segments and serves the adversary first while it is short of 128
$(eval $(call toptest,top_isolation_long_feed,top_build_full,76,+TEST=isolation_long_feed))
$(eval $(call toptest,top_isolation_long_feed_unequal,top_build_full,77,+TEST=isolation_long_feed +UNEQUAL))
# The unequal feed with the other reading of each of its points at once
$(eval $(call toptest,top_isolation_long_feed_alternative,top_build_full,77,+TEST=isolation_long_feed +UNEQUAL \
  +FEED_WAITING=all +FEED_FLIGHT=stream +FEED_MISS=again +FEED_FLOWS=random +FEED_TURN_CYCLE +IDLE_RESET))
# The same tenants fed in fixed turns, tenant 0 on every fourth, with a turn
# not taken passed at once to the next tenant
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_iso_turns.sv
$(eval $(call toptest,top_isolation_long_turns,top_build_full,81,+TEST=isolation_long_turns))
$(eval $(call toptest,top_isolation_long_turns_unequal,top_build_full,82,+TEST=isolation_long_turns +UNEQUAL))
# Report shares of three tenants whose contexts share every lane
$(eval $(call toptest,top_report_share_lanes,top_build_small,73,+TEST=report_share))
# Throughput on random text without the filter of top_throughput
$(eval $(call toptest,top_throughput_random,top_build_full,74,+TEST=throughput_random))
# Floors raised and lowered while the tenant holds records or piece records
$(BUILD)/top_build_small/Vimd_tb_top $(BUILD)/top_build_full/Vimd_tb_top $(BUILD)/top_build_narrow/Vimd_tb_top: \
  dv/top/imd_tb_tests_floor_change.sv
$(eval $(call toptest,top_floor_change,top_build_small,76,+TEST=floor_change))
$(eval $(call toptest,top_floor_change_pieces,top_build_small,77,+TEST=floor_change +PIECES))

# LONG SET
# Outside CI: the extra seeds of the random test, the further forms of each
# performance measurement, two runs of several minutes, and the top-level
# forms of image faults that unit benches check. make test
# measures throughput, isolation and latency once each at full size
# (top_throughput, top_isolation_reads, top_latency).
LONG_TESTS += top_random_2 top_random_3
LONG_TESTS += top_throughput_short
LONG_TESTS += top_isolation_reads_unequal top_isolation_matches top_isolation_matches_unequal \
  top_isolation_reads_own top_isolation_reads_long top_isolation_reads_unequal_long
LONG_TESTS += top_latency_adversary top_latency_ring_fail
LONG_TESTS += top_isolation_long_pieces_unequal top_isolation_long_feed_unequal top_isolation_long_feed_alternative \
  top_isolation_long_turns_unequal top_throughput_random
LONG_TESTS += top_stream_mixed_full
# Three swaps with random traffic, a run of several minutes. Swaps with
# flows stopped inside patterns, drains, migrating segments and epochs that
# wrap run in make test (top_swap, top_swap_image, top_drain, top_two_live,
# top_bridge_block, top_bridge_slot, top_epoch_wrap).
LONG_TESTS += top_epoch_random
# Path-node slots of undefined tag, runs of IDs past the last slot, and
# failure slots that lead deeper, out of the region or to the header. The
# lane's detection of each is checked by the matcher bench (matcher_pathcode,
# matcher_pathptrs, matcher_slotdeeper, matcher_slotrange, matcher_slotkind),
# and the block's stop of only that tenant and the reset after it by
# top_malformed, top_loops and top_path_loops, which run the same sequence.
LONG_TESTS += top_bad_tag top_bad_run top_bad_slot_deeper top_bad_slot_range top_bad_slot_kind
# Two full-size images in one tenant. Swaps with flows stopped inside
# patterns, and both slots of a tenant live at once, run in make test on the
# reduced build (top_swap, top_swap_image, top_two_live).
LONG_TESTS += top_two_images

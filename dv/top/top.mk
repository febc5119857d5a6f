TOP_BASE_TESTS := top_smoke top_alu_fp top_rvc top_fusion top_straddle top_calls top_indirect \
	top_illegal top_fencei top_axi_error top_traps top_sv39 top_stream top_branches top_interrupts top_reset top_perf \
	top_noncanon top_regs
PRED_TESTS := top_copy40 top_copy40_fixed top_large top_large_bim top_perc_theta top_perc_toggle top_perc_flush top_pred_off \
	top_ras_nested top_ras_overflow top_ras_backend top_ras_overrides top_ras_predecode top_ind_pattern \
	top_far_targets top_cold_btb top_commit_stall top_commit_stall_nouc
VM_TESTS := top_vm_perm top_sv48 top_vm_switch top_vm_fault top_vm_walk top_pmp_tor
UC_TESTS := top_uc_perf top_uc_redirect top_uc_redirect_l0off top_uc_b2b top_uc_smc top_uc_sfence top_uc_flush \
	top_uc_straddle top_uc_collide top_uc_fuse_split
NOUC_TESTS := $(addsuffix _nouc,$(TOP_BASE_TESTS))
S3_TESTS := top_s3_squash top_s3_squash_nouc top_s3_redirect top_s3_redirect_nouc
# random programs: the fixed seeds run by make check, and variants for seed sweeps
# failing seeds of the sweeps stay in the list, each in dv/known_failures
RANDOM_TESTS := top_random top_random_nouc top_random_s4 top_random_evict top_random_stress_s2 \
	top_random_vm top_random_vm48 top_random_ooo top_random_vm_ooo
RANDOM_SWEEP_TESTS := top_random_predoff top_random_pflush top_random_regs top_random_stress \
	top_random_vm_stress top_random_vm48_nouc
# redirects out of age order from the back-end model, on shared programs
OOO_TESTS := top_ras_nested_ooo top_ras_backend_ooo top_indirect_ooo top_sv39_ooo top_uc_redirect_ooo \
	top_uc_ooo_latency top_uc_ooo_latency_nouc top_uc_ooo_build top_uc_ooo_fill top_uc_ooo_full
TOP_TESTS := $(TOP_BASE_TESTS) top_stream_pf top_stream_pf_fast top_stream_miss $(PRED_TESTS) $(VM_TESTS) $(UC_TESTS) $(NOUC_TESTS) \
	$(OOO_TESTS) $(S3_TESTS) $(RANDOM_TESTS)
TESTS += $(TOP_TESTS)

TOP_BUILD  := $(BUILD)/top
PROG_BUILD := $(BUILD)/progs
CASES      := dv/tests/cases

RV_PREFIX ?= riscv64-unknown-elf-
RV_CFLAGS := -march=rv64gc -mabi=lp64d -nostdlib -nostartfiles -T $(CASES)/link.ld
SPIKE     ?= $(shell python3 -c "import riscv, os; print(os.path.join(os.path.dirname(riscv.__file__), 'data', 'bin', 'spike'))")
SPIKE_MEM ?= 0x80000000:0x100000

TOP_TB_FILES := dv/model/knp_ref_pkg.sv dv/model/knp_ref_ras_pkg.sv dv/top/knp_tb_pkg.sv \
	dv/top/knp_tb_ras_pkg.sv dv/top/knp_tb_axi_l2.sv dv/top/knp_tb_ptw.sv dv/top/knp_tb_apb.sv \
	dv/top/knp_tb_backend.sv dv/top/knp_tb_perc_model.sv dv/top/knp_tb_uc.sv \
	dv/top/knp_tb_figures.sv dv/top/knp_tb_dir_src.sv dv/top/knp_tb_s3.sv dv/top/tb_top.sv

# copy-40 programs: iterations, and executions of the copy branch left out as warm-up
COPY_TESTS := top_copy40 top_copy40_fixed top_copy40_window
COPY_ITERATIONS := 1500
COPY_WARM := 1000
PRED_TESTS += top_copy40_window
TOP_TESTS += top_copy40_window
TESTS += top_copy40_window

# one branch at the start of every 32-byte window, 500 executions of the copy branch counted
COPY_ITERATIONS_top_copy40_window := 900
COPY_WARM_top_copy40_window := 400

# large-footprint program: passes, and executions of each branch left out as warm-up
LARGE_TESTS := top_large
LARGE_PASSES := 32
LARGE_WARM := 16

# program, spike memory map and testbench options of each test
PROG_top_smoke      := smoke
PROG_top_alu_fp     := alu_fp
PROG_top_rvc        := rvc
PROG_top_fusion     := fusion
PROG_top_straddle   := straddle
PROG_top_calls      := calls
PROG_top_indirect   := indirect
PROG_top_illegal    := illegal
PROG_top_fencei     := fencei
PROG_top_axi_error  := axi_error
PROG_top_traps      := traps
PROG_top_sv39       := sv39
PROG_top_stream     := stream
PROG_top_stream_pf  := stream
PROG_top_branches   := branches
PROG_top_interrupts := branches
PROG_top_reset      := calls
PROG_top_perf       := perf
PROG_top_noncanon   := noncanon
PROG_top_regs       := regs
PROG_top_vm_perm    := vm_perm
PROG_top_sv48       := sv48
PROG_top_vm_switch  := vm_switch
PROG_top_copy40     := copy
PROG_top_copy40_fixed := copy
PROG_top_copy40_window := copy
PROG_top_perc_theta := branches
PROG_top_pred_off   := indirect
PROG_top_ras_overflow := ras_overflow
PROG_top_ras_backend := ras_backend
PROG_top_ind_pattern := ind_pattern
PROG_top_far_targets := far_targets
PROG_top_vm_fault   := vm_fault
PROG_top_vm_walk    := vm_walk
PROG_top_pmp_tor    := pmp_tor
PROG_top_perc_flush := branches
PROG_top_uc_perf    := uc_perf
PROG_top_uc_redirect := uc_redirect
PROG_top_uc_b2b     := uc_b2b
PROG_top_uc_smc     := uc_smc
PROG_top_uc_sfence  := uc_sfence
PROG_top_uc_fuse_split := uc_fuse_split
PROG_top_commit_stall := commit_stall
PROG_top_s3_squash  := s3_squash
PROG_top_s3_redirect := s3_redirect

# tests that share another test's program and trace
SHARED_top_uc_redirect_l0off := top_uc_redirect
SHARED_top_perc_toggle := top_copy40
SHARED_top_large_bim := top_large
SHARED_top_stream_pf_fast := top_stream_pf
SHARED_top_uc_flush    := top_calls
SHARED_top_uc_straddle := top_straddle
SHARED_top_uc_collide  := top_branches
SHARED_top_commit_stall_nouc := top_commit_stall
SHARED_top_s3_squash_nouc := top_s3_squash
SHARED_top_s3_redirect_nouc := top_s3_redirect
$(foreach t,$(TOP_BASE_TESTS),$(eval SHARED_$(t)_nouc := $(t)))
SHARED_top_ras_nested_ooo := top_ras_nested
SHARED_top_ras_backend_ooo := top_ras_backend
SHARED_top_indirect_ooo := top_indirect
SHARED_top_sv39_ooo := top_sv39
$(foreach t,top_uc_redirect_ooo top_uc_ooo_latency top_uc_ooo_latency_nouc top_uc_ooo_build \
	top_uc_ooo_fill top_uc_ooo_full,$(eval SHARED_$(t) := top_uc_redirect))

MEM_top_axi_error   := 0x80000000:0x40000,0x80080000:0x40000
MEM_top_far_targets := 0x80000000:0x500000

ARGS_top_smoke      := +min_mispredicts=1
ARGS_top_alu_fp     := +min_mispredicts=1
ARGS_top_rvc        := +min_fused=1
ARGS_top_fusion     := +min_fused=30
ARGS_top_straddle   := +min_block_straddlers=20 +min_page_straddlers=6
ARGS_top_calls      := +min_mispredicts=1
ARGS_top_indirect   := +min_mispredicts=100
ARGS_top_illegal    := +min_exceptions=40
ARGS_top_fencei     := +min_fence_i=18 +min_sfence_vma=24 +min_refetched_lines=1 \
	+min_redirects_on_fill=1
ARGS_top_axi_error  := +mem_size=c0000 +axi_err_lo=80040000 +axi_err_hi=80080000 \
	+min_faults=12 +min_axi_errors=12 +min_redirects_on_fill=1
ARGS_top_traps      := +ready_pct=15 +commit_delay_min=20 +commit_delay_max=60 +min_exceptions=60
ARGS_top_sv39       := +min_faults=12 +min_walks=2 \
	+ready_pct=15 +commit_delay_min=20 +commit_delay_max=60
ARGS_top_stream     := +min_repeated_lines=1000
ARGS_top_stream_pf  := +pf_compare +commit_delay_min=40 +commit_delay_max=80
ARGS_top_stream_pf_fast := +pf_compare +pf_figure=stream_fast
# UC_EN clear and PF_EN set, the back end always ready, and an l2 that sends the bursts in ar
# order, each with its first beat 31 cycles after the ar handshake and one beat per cycle
ARGS_top_stream_miss := +apb_ctrl=5f +ready_pct=100 +redirect_delay_max=0 +commit_delay_min=4 \
	+commit_delay_max=8 +axi_arready_pct=100 +axi_latency=30 +axi_jitter=0 +axi_r_idle_pct=0 \
	+axi_r_in_order +miss_figure=top_stream_miss_r_beats_per_cycle +miss_warm=2000 \
	+miss_window=12000
ARGS_top_branches   := +min_mispredicts=100 +min_fused=100
ARGS_top_interrupts := +interrupt_permille=20 +min_interrupts=200 +min_block_start_interrupts=20 \
	+min_fused=100
ARGS_top_reset      := +reset_at=1500
ARGS_top_perf       := +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 +warm_blocks=1200 \
	+commit_delay_min=4 +commit_delay_max=8
ARGS_top_noncanon   := +min_faults=42 +min_wide_faults=36 +axi_forbid_hi=2000 +min_history_restores=40 \
	+min_history_restores_no_lookup=20
ARGS_top_regs       := +apb_regs +reset_at=9000 +min_mispredicts=100
ARGS_top_vm_perm    := +min_faults=17 +min_upper_faults=6 +min_csr_redirects=20 +min_walks=4
ARGS_top_sv48       := +min_faults=6 +min_walks=140 +min_sfence_vma=6 +min_uc_after_sfence=1
ARGS_top_vm_switch  := +min_csr_redirects=20 +min_sfence_vma=4 +min_walks=8 \
	+min_uc_kept_asid_hits=64 +min_uc_fenced_asid_misses=8
ARGS_top_copy40     := +copy_figure=copy40_random_accuracy +copy_warm=$(COPY_WARM) \
	+copy_limit_permille=990 +apb_final
ARGS_top_copy40_fixed := +copy_figure=copy40_fixed_accuracy +copy_warm=$(COPY_WARM)
ARGS_top_copy40_window := +copy_figure=copy40_window_accuracy \
	+copy_warm=$(COPY_WARM_top_copy40_window) +copy_limit_permille=990 +apb_final
LARGE_ARGS := +branch_classes=$(PROG_BUILD)/top_large/predictable.txt +class_warm=$(LARGE_WARM)
ARGS_top_large      := $(LARGE_ARGS) +class_figure=large_perc
# PERC_EN cleared from the first cycle out of reset, so the bimodal hint decides
ARGS_top_large_bim  := $(LARGE_ARGS) +class_figure=large_bimodal +apb_ctrl=7b
ARGS_top_perc_theta := +theta=ff +min_perc_saturated=1 +apb_final +min_misp_perc=100
ARGS_top_perc_toggle := +perc_toggle_every=4 +apb_final +min_misp_l0=100 +min_misp_bim=1000 \
	+min_misp_perc=1000 +min_misp_none=50
ARGS_top_pred_off   := +ctrl=63 +min_mispredicts=100 +apb_final +min_misp_bim=1
ARGS_top_ras_nested := +ras_figure=ras_nested +ras_max_mispredicts=0 +min_ras_right=2000 +apb_final
ARGS_top_ras_overflow := +ras_figure=ras_overflow +ras_wrong_path_pushes=31 \
	+min_ras_deep_mispredicts=60 +min_ras_right=100 +min_ras_overflows=60 +apb_final
ARGS_top_ras_backend := +ras_figure=ras_backend +min_ras_right=1000 +min_mispredicts=300 +apb_final
ARGS_top_ras_overrides := +ras_figure=ras_overrides +min_ras_right=300 +apb_final
ARGS_top_ras_predecode := +ras_figure=ras_predecode +min_ras_right=300 +apb_final
ARGS_top_ind_pattern := +ras_figure=ind_pattern +ind_warm=500 +apb_final
ARGS_top_far_targets := +mem_size=500000 +ras_figure=far_targets +ras_max_mispredicts=0 \
	+min_ras_right=1000 +ind_warm=320 +ind_check +far_sites=6 +min_far_site_execs=300 +apb_final
ARGS_top_vm_fault   := +min_faults=21 +min_upper_faults=6 +min_walks=10
ARGS_top_vm_walk    := +ptw_latency=300 +min_fences_in_walk=12 +min_sfence_vma=32 +min_walks=32
ARGS_top_pmp_tor    := +min_faults=15 +min_upper_faults=3
ARGS_top_perc_flush := +pred_flush_every=1500 +min_pred_flushes=5 +min_mispredicts=100
# cold code behind a back end that commits at full rate, and commit stalls of 200 cycles that
# start at every block of a 40-block loop in turn
ARGS_top_cold_btb   := +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=1 +commit_delay_max=1 +commit_refused_figure=cold_commit_refused_cycles \
	+apb_final
STALL_BACKEND := +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 +commit_delay_min=4 \
	+commit_delay_max=8 +commit_stall=200 +commit_stall_phases=40 +min_commit_stalls=150 \
	+min_stall_redirects=2 +commit_refused_figure=stall_commit_refused_cycles
ARGS_top_commit_stall := $(STALL_BACKEND) +min_stall_latency_uc=1
ARGS_top_commit_stall_nouc := $(STALL_BACKEND) +min_stall_latency_ic=1 +apb_ctrl=5f

# micro-op cache tests, which need knp_uc and its line monitor
UC_COVER := +min_uc_lines=1 +min_uc_uops=1
ARGS_top_uc_perf    := $(UC_COVER) +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8
ARGS_top_uc_redirect := $(UC_COVER) +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8 +min_latency_uc=100
ARGS_top_uc_redirect_l0off := $(ARGS_top_uc_redirect) +apb_ctrl=7e +latency_suffix=_l0_miss
ARGS_top_uc_b2b     := $(UC_COVER) +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8 +redirect_repeat=3 +redirect_repeat_gap_max=2 \
	+latency_suffix=_b2b +min_latency_uc=100 +min_redirects_repeated=100 +min_forced_redirects=200 \
	+min_forced_b2b_redirects=50 +min_forced_b2b_btb=10 +min_forced_b2b_perc=10 +min_forced_b2b_ind=2 \
	+min_forced_b2b2b_redirects=1
ARGS_top_uc_smc     := $(UC_COVER) +ready_pct=100 +redirect_delay_max=0 +min_fence_i=24 \
	+min_uc_fence_builds=8 +min_uc_rewritten_uops=64
ARGS_top_uc_sfence  := $(UC_COVER) +min_sfence_vma=64 +min_uc_sfence_lines=1 +min_uc_sfence_merges=24
ARGS_top_uc_flush   := $(UC_COVER) +apb_uc_flush_every=300 +min_uc_apb_flushes=5 \
	+min_uc_flush_lines=1
ARGS_top_uc_straddle := $(UC_COVER) $(ARGS_top_straddle) +min_uc_straddlers=20
ARGS_top_uc_fuse_split := $(UC_COVER) +min_fused=200
ARGS_top_uc_collide := $(UC_COVER) +redirect_delay_sweep +redirect_delay_max=8 \
	+min_uc_redirects_on_build=1

# s3 overrides against fetch: squashed blocks and their lines, and the first block after a
# redirect overridden with its end moved earlier or later, on each stream
S3_BACKEND := +s3_monitor +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8
ARGS_top_s3_squash  := $(UC_COVER) $(S3_BACKEND) +min_s3_overrides=100 +min_s3_squash_c1=20 \
	+min_s3_dead=20
ARGS_top_s3_squash_nouc := $(S3_BACKEND) +apb_ctrl=5f +min_s3_overrides=100 +min_s3_squash_c1=20 \
	+min_s3_dead=20
ARGS_top_s3_redirect := $(UC_COVER) $(S3_BACKEND) +s3_latency +min_s3_uc_earlier=50 \
	+min_s3_uc_later=50
ARGS_top_s3_redirect_nouc := $(S3_BACKEND) +apb_ctrl=5f +s3_latency +min_s3_icache_earlier=50 \
	+min_s3_icache_later=50

# every other top-level test again with UC_EN cleared from the first cycle out of reset
$(foreach t,$(TOP_BASE_TESTS),$(eval ARGS_$(t)_nouc := $(ARGS_$(t)) +apb_ctrl=5f))

.PHONY: $(addprefix build-,$(TOP_TESTS) $(RANDOM_SWEEP_TESTS)) \
	$(addprefix test-,$(TOP_TESTS) $(RANDOM_SWEEP_TESTS))

$(TOP_BUILD)/tb_top: $(TOP_TB_FILES) $(PKG_FILES) $(LIB_FILES) $(RTL_F) $(wildcard rtl/*/*.sv)
	@mkdir -p $(TOP_BUILD)
	$(VSIM) --top-module tb_top -Mdir $(TOP_BUILD) -o tb_top -f $(RTL_F) $(TOP_TB_FILES)

# program, image and spike trace
$(PROG_BUILD)/%/prog.elf: $(CASES)/crt.S $(CASES)/link.ld
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc $(RV_CFLAGS) -o $@ $(CASES)/crt.S $(filter-out $(CASES)/crt.S,$(filter %.S,$^))

$(PROG_BUILD)/%/image.hex: $(PROG_BUILD)/%/prog.elf
	$(RV_PREFIX)objcopy -O verilog --change-addresses=-0x80000000 $< $@

$(PROG_BUILD)/%/trace.txt: $(PROG_BUILD)/%/prog.elf dv/top/spike_trace.py
	@test -x "$(SPIKE)" || { echo "FAIL spike not found (PyPI package spike)"; exit 1; }
	@command -v dtc > /dev/null || { echo "FAIL dtc not found (Debian package device-tree-compiler)"; exit 1; }
	timeout 120 $(SPIKE) --isa=rv64gc --pmpgranularity=64 -m$(or $(MEM_$*),$(SPIKE_MEM)) -l --log-commits \
		$(SPIKE_ARGS_$*) --log=$(@D)/spike.log $< > $(@D)/spike.out 2>&1
	python3 dv/top/spike_trace.py $(@D)/spike.log $@ --csr $(@D)/csr.txt $(TRACE_ARGS_$*) \
		--tohost $$($(RV_PREFIX)nm $< | awk '$$3 == "tohost" {print $$1}') \
		--start=$$($(RV_PREFIX)nm $< | awk '$$3 == "s_main" {print $$1}')

# generated programs, one generator seed per test
GEN_TESTS := top_branches top_interrupts top_perc_theta top_perc_flush
GEN_SEED_top_branches := 1
GEN_SEED_top_interrupts := 2
GEN_SEED_top_perc_theta := 1
GEN_SEED_top_perc_flush := 1

$(PROG_BUILD)/%/branches.S: $(CASES)/gen_branches.py
	@mkdir -p $(@D)
	python3 $< --seed $(GEN_SEED_$*) > $@

$(foreach t,$(GEN_TESTS),$(eval $(PROG_BUILD)/$(t)/prog.elf: $(PROG_BUILD)/$(t)/branches.S))

# cold straight-line program
$(PROG_BUILD)/top_cold_btb/cold.S: $(CASES)/gen_cold.py
	@mkdir -p $(@D)
	python3 $< --blocks 1500 --passes 2 > $@

$(PROG_BUILD)/top_cold_btb/prog.elf: $(PROG_BUILD)/top_cold_btb/cold.S

# straight-line code four times the i-cache, every line a miss
$(PROG_BUILD)/top_stream_miss/stream_long.S: $(CASES)/gen_stream_long.py
	@mkdir -p $(@D)
	python3 $< --kib 256 --passes 2 > $@

$(PROG_BUILD)/top_stream_miss/prog.elf: $(PROG_BUILD)/top_stream_miss/stream_long.S

# copy-40 program of each test
COPY_VARIANT_top_copy40 := random
COPY_VARIANT_top_copy40_fixed := fixed
COPY_VARIANT_top_copy40_window := window

$(PROG_BUILD)/%/copy.S: $(CASES)/gen_copy.py
	@mkdir -p $(@D)
	python3 $< --seed 1 --iterations $(or $(COPY_ITERATIONS_$*),$(COPY_ITERATIONS)) \
		--variant $(COPY_VARIANT_$*) > $@

$(foreach t,$(COPY_TESTS),$(eval $(PROG_BUILD)/$(t)/prog.elf: $(PROG_BUILD)/$(t)/copy.S))

# large-footprint program and the addresses of its predictable branches
$(PROG_BUILD)/%/large.S: $(CASES)/gen_large.py
	@mkdir -p $(@D)
	python3 $< --seed 1 --passes $(LARGE_PASSES) > $@

$(PROG_BUILD)/%/predictable.txt: $(PROG_BUILD)/%/prog.elf
	$(RV_PREFIX)nm $< | awk '$$3 ~ /^pred_[0-9]+$$/ {print $$1}' > $@

$(foreach t,$(LARGE_TESTS),$(eval $(PROG_BUILD)/$(t)/prog.elf: $(PROG_BUILD)/$(t)/large.S))
build-top_large build-top_large_bim: $(PROG_BUILD)/top_large/predictable.txt

# call and return programs of the return-address stack tests
RAS_GEN_TESTS := top_ras_nested top_ras_overrides top_ras_predecode
RAS_VARIANT_top_ras_nested := nested
RAS_VARIANT_top_ras_overrides := overrides
RAS_VARIANT_top_ras_predecode := predecode

$(PROG_BUILD)/%/ras.S: $(CASES)/gen_ras.py
	@mkdir -p $(@D)
	python3 $< --variant $(RAS_VARIANT_$*) > $@

$(foreach t,$(RAS_GEN_TESTS),$(eval $(PROG_BUILD)/$(t)/prog.elf: $(PROG_BUILD)/$(t)/ras.S))

# random programs of gen_random.py, one folder per seed, body segments, iterations and, for a
# translated program, its mode
# The generator seed is SEED, so make test-top_random SEED=n runs program n with simulation
# seed n. A test that sets RANDOM_SEED_<test> keeps its program whatever SEED is.
RANDOM_ALL := $(RANDOM_TESTS) $(RANDOM_SWEEP_TESTS)
RANDOM_SEED_top_random_s4 := 4
RANDOM_SEED_top_random_evict := 2
RANDOM_SEGMENTS_top_random_evict := 12
RANDOM_ITERATIONS_top_random_evict := 2
RANDOM_SEED_top_random_stress_s2 := 2
RANDOM_VM_top_random_vm := sv39
RANDOM_VM_top_random_vm48 := sv48
RANDOM_VM_top_random_vm_stress := sv39
RANDOM_VM_top_random_vm48_nouc := sv48
RANDOM_VM_top_random_vm_ooo := sv39
random_prog = random_$(or $(RANDOM_SEED_$(1)),$(SEED))_$(or $(RANDOM_SEGMENTS_$(1)),40)_$(or \
	$(RANDOM_ITERATIONS_$(1)),6)$(if $(RANDOM_VM_$(1)),_$(RANDOM_VM_$(1)))
RANDOM_PROGS := $(sort $(foreach t,$(RANDOM_ALL),$(call random_prog,$(t))))

$(PROG_BUILD)/random_%/random.S: $(CASES)/gen_random.py
	@mkdir -p $(@D)
	python3 $< --seed $(word 1,$(subst _, ,$*)) --segments $(word 2,$(subst _, ,$*)) \
		--iterations $(word 3,$(subst _, ,$*)) $(addprefix --vm ,$(word 4,$(subst _, ,$*))) > $@.tmp
	mv $@.tmp $@

$(foreach p,$(RANDOM_PROGS),$(eval $(PROG_BUILD)/$(p)/prog.elf: $(PROG_BUILD)/$(p)/random.S))

RANDOM_COVER := +min_mispredicts=1 +min_fused=1 +min_exceptions=1 +min_fence_i=1 \
	+min_block_straddlers=1 +min_page_straddlers=3
RANDOM_UC_COVER := $(UC_COVER) +min_uc_evict_lines=1
RANDOM_BACKEND := +ready_pct=70 +commit_delay_max=24 +redirect_delay_max=6 \
	+interrupt_permille=2 +min_interrupts=1
ARGS_top_random := $(RANDOM_COVER) $(RANDOM_BACKEND) $(RANDOM_UC_COVER) +apb_uc_flush_every=4000 \
	+min_uc_apb_flushes=1
ARGS_top_random_nouc := $(RANDOM_COVER) $(RANDOM_BACKEND) +apb_ctrl=5f
ARGS_top_random_predoff := $(RANDOM_COVER) $(RANDOM_BACKEND) $(RANDOM_UC_COVER) +ctrl=60
ARGS_top_random_pflush := $(RANDOM_COVER) $(RANDOM_BACKEND) $(RANDOM_UC_COVER) +pred_flush_every=1500 \
	+min_pred_flushes=2
ARGS_top_random_regs := $(RANDOM_COVER) $(RANDOM_BACKEND) $(RANDOM_UC_COVER) +apb_regs +reset_at=15000
# translated programs: ITLB misses are seen as walk requests
RANDOM_VM_COVER := +min_walks=30 +min_walks_4k=20 +min_walks_2m=1 +min_walks_1g=1 \
	+min_fault_walks=6 +min_faults=24 +min_upper_faults=6 +min_sfence_vma=6 +min_csr_redirects=24
ARGS_top_random_vm := $(RANDOM_COVER) $(RANDOM_BACKEND) $(RANDOM_UC_COVER) $(RANDOM_VM_COVER) \
	+apb_uc_flush_every=4000 +min_uc_apb_flushes=1
ARGS_top_random_vm48 := $(ARGS_top_random_vm) +min_walks_512g=1
ARGS_top_random_vm48_nouc := $(RANDOM_COVER) $(RANDOM_BACKEND) $(RANDOM_VM_COVER) +min_walks_512g=1 \
	+apb_ctrl=5f
ARGS_top_random_s4 = $(ARGS_top_random)
ARGS_top_random_evict = $(ARGS_top_random)
ARGS_top_random_stress_s2 = $(ARGS_top_random_stress)
ARGS_top_random_stress := $(RANDOM_COVER) $(RANDOM_UC_COVER) +ready_pct=20 +commit_delay_min=16 \
	+commit_delay_max=64 +redirect_delay_sweep +redirect_delay_max=8 +interrupt_permille=10 \
	+min_interrupts=1 +axi_arready_pct=30 +axi_latency=60 +axi_jitter=40
ARGS_top_random_vm_stress = $(ARGS_top_random_stress) $(RANDOM_VM_COVER)

# out-of-order redirects: the back end sends redirects from wrong-path micro-ops ahead of a
# pending mispredict, 1 to 5 cycles apart
OOO := +ooo_pct=70
ooo_cover = +min_ooo_episodes=$(1) +min_ooo_doubles=$(2) +min_ooo_same_entry=$(3) \
	+min_ooo_younger_entry=$(4) +min_ooo_exceptions=$(5) +min_ooo_gap1=$(6) +min_ooo_gap2=$(6) \
	+min_ooo_gap3=$(6) +min_ooo_gap4=$(6) +min_history_restores=$(7)
ARGS_top_random_ooo = $(ARGS_top_random) $(OOO) $(call ooo_cover,1000,200,300,800,800,200,2000)
ARGS_top_random_vm_ooo = $(ARGS_top_random_vm) $(OOO) $(call ooo_cover,600,100,250,400,500,100,1500)
ARGS_top_ras_nested_ooo := +ras_figure=ras_nested_ooo +min_ras_right=2000 +apb_final +ooo_pct=100 \
	$(call ooo_cover,60,10,60,5,30,10,100)
ARGS_top_ras_backend_ooo := +ras_figure=ras_backend_ooo +min_ras_right=1000 +min_mispredicts=300 \
	+apb_final $(OOO) $(call ooo_cover,250,30,60,200,100,40,500)
ARGS_top_indirect_ooo := +min_mispredicts=100 $(OOO) $(call ooo_cover,150,30,20,150,80,25,300)
ARGS_top_sv39_ooo := +min_faults=12 +min_walks=2 +ooo_pct=100 $(call ooo_cover,20,4,20,0,10,2,10)
# Younger redirects pick their own entry at 55%, because the timing of the S3 trim left the
# same-entry cover point four short at the default 50%.
ARGS_top_uc_redirect_ooo := $(UC_COVER) +commit_delay_min=4 +commit_delay_max=8 +apb_final $(OOO) \
	+ooo_same_pct=55 $(call ooo_cover,300,60,150,200,150,60,600)
# the older redirect 1 to 4 cycles after a younger one in a younger entry, latency measured
OOO_LATENCY := +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 +commit_delay_min=4 \
	+commit_delay_max=8 +ooo_pct=100 +ooo_same_pct=0 +ooo_second_pct=0 +ooo_gap_sweep \
	+ooo_gap_max=4 +latency_ooo +latency_suffix=_ooo +min_ooo_gap1=100 +min_ooo_gap2=100 \
	+min_ooo_gap3=100 +min_ooo_gap4=100
ARGS_top_uc_ooo_latency := $(UC_COVER) $(OOO_LATENCY) +min_latency_ooo_uc=100 +min_history_restores=500
ARGS_top_uc_ooo_latency_nouc := $(OOO_LATENCY) +apb_ctrl=5f +min_latency_ooo_ic=100 +min_history_restores=500
# the younger redirect's target is built from the decoder when the older one lands, which
# takes gaps up to 8 because the decoder's first group comes about 5 cycles after a redirect;
# every redirect into the loop is measured, the younger ones to the loop head included
ARGS_top_uc_ooo_build := $(UC_COVER) +ooo_pct=100 +ooo_random_pct=0 +ooo_second_pct=0 \
	+ooo_gap_sweep +ooo_gap_max=8 +apb_uc_flush_every=300 +latency_suffix=_ooo_build \
	+min_uc_older_on_build=50 +min_history_restores=500
# the older redirect in the cycle the younger redirect's target line arrives; random fills
# evict the loop's lines, so decoder-served redirects are not measured
ARGS_top_uc_ooo_fill := $(UC_COVER) +ooo_pct=100 +ooo_random_pct=100 +ooo_second_pct=0 \
	+ooo_exception_pct=0 +ooo_gap_sweep +ooo_gap_max=15 +axi_arready_pct=100 +axi_latency=2 \
	+axi_jitter=4 +latency_ooo +latency_uc_only +latency_suffix=_ooo_fill +min_ooo_on_fill=5 \
	+min_history_restores=500
# the older redirect names the oldest entry of a full FTQ
ARGS_top_uc_ooo_full := $(UC_COVER) +ready_pct=100 +commit_delay_min=1 +commit_delay_max=2 \
	+ooo_pct=100 +ooo_full +ooo_wait_max=400 +latency_suffix=_ooo_full +min_ooo_full_oldest=200 \
	+min_history_restores=300

define TOP_PROG
$(PROG_BUILD)/$(1)/prog.elf: $(CASES)/$(PROG_$(1)).S
endef
$(foreach t,$(filter-out $(GEN_TESTS) $(COPY_TESTS) $(LARGE_TESTS) $(RAS_GEN_TESTS) $(RANDOM_TESTS) top_cold_btb,$(TOP_TESTS)),$(if $(PROG_$(t)),$(eval $(call TOP_PROG,$(t)))))

# labels that bound measured windows and slow lines, and a supervisor entry
$(PROG_BUILD)/%/symbols.args: $(PROG_BUILD)/%/prog.elf
	$(RV_PREFIX)nm $< | awk '$$3 ~ /^(chain|call_chain|miss|slow|stream|lat|s3|cold|stall|uc_loop[0-9])_(lo|hi)$$/ \
		{printf "+%s=%s ", $$3, $$1} $$3 == "s_main" {printf "+boot_addr=%s ", $$1} \
		$$3 == "copy_branch" {printf "+copy_pc=%s ", $$1} \
		$$3 == "ras_warm" {printf "+ras_warm=%s ", $$1} $$3 == "ind_site" {printf "+ind_pc=%s ", $$1} \
		$$3 ~ /^far_site_[0-9]+$$/ {printf "+%s=%s ", $$3, $$1}' > $@

define TOP_TEST
# the program is built with the binary, so that tests sharing a program never build it at once
build-$(1): $(TOP_BUILD)/tb_top $(PROG_BUILD)/$(2)/image.hex $(PROG_BUILD)/$(2)/trace.txt \
		$(PROG_BUILD)/$(2)/symbols.args

test-$(1): build-$(1) $(PROG_BUILD)/$(2)/image.hex $(PROG_BUILD)/$(2)/trace.txt \
		$(PROG_BUILD)/$(2)/symbols.args
	$(TOP_BUILD)/tb_top $(RUN_ARGS) +image=$(PROG_BUILD)/$(2)/image.hex \
		+trace=$(PROG_BUILD)/$(2)/trace.txt +csr=$(PROG_BUILD)/$(2)/csr.txt \
		$$$$(cat $(PROG_BUILD)/$(2)/symbols.args) $(ARGS_$(1))
endef
$(foreach t,$(filter-out $(RANDOM_TESTS),$(TOP_TESTS)),$(eval $(call TOP_TEST,$(t),$(or $(SHARED_$(t)),$(t)))))
$(foreach t,$(RANDOM_ALL),$(eval $(call TOP_TEST,$(t),$(call random_prog,$(t)))))

# Fetch at the top of the address space, redirect latency after redirects away from lines that
# missed, and direct jumps at the end of a micro-op cache hit. The code below 2^48 is written by
# the program, and the testbench alone places 0x1111 at physical address 0.
EDGE_TESTS := top_space_end top_space_end_sv48 top_squash_latency top_squash_latency_nouc \
	top_uc_pd_jump top_uc_pd_jump_jal top_uc_pd_jump_straddle
TOP_TESTS += $(EDGE_TESTS)
TESTS += $(EDGE_TESTS)

PROG_top_space_end := space_end
PROG_top_space_end_sv48 := space_end_sv48
PROG_top_squash_latency := squash_latency
SHARED_top_squash_latency_nouc := top_squash_latency
MEM_top_space_end := 0x80000000:0x100000,0xfffffffff000:0x1000

ARGS_top_space_end := +mem_pages=fffffffff000,0 +mem_halves=0:1111 \
	+interrupt_pcs=fffffffffffe,ffffffffffe0 +min_interrupts_at_pcs=6 +min_faults=6 +min_upper_faults=6
ARGS_top_space_end_sv48 := +interrupt_pcs=7ffffffffffe,7fffffffffe0,fffffffffffffffe,ffffffffffffffe0 \
	+min_interrupts_at_pcs=12 +min_faults=6 +min_upper_faults=6 +min_page_straddlers=6 +min_walks=4

# 60 episodes from cycle 3000 on, with fills 30 to 70 cycles after the AR handshake
SQUASH_BACKEND := +ready_pct=100 +axi_arready_pct=100 +axi_latency=30 +axi_jitter=40 \
	+redirect_delay_max=0 +commit_delay_min=4 +commit_delay_max=8 +squash_episodes=60 \
	+squash_from=3000 +squash_head=800046ba +squash_cold=80009000 +squash_cold_bytes=800 \
	+latency_all_causes +latency_hits_only +warm_redirects=0 +latency_suffix=_squash
ARGS_top_squash_latency := $(SQUASH_BACKEND) +min_latency_uc=100
ARGS_top_squash_latency_nouc := $(SQUASH_BACKEND) +apb_ctrl=5f +theta=94 +min_latency_ic=100

# L0 and L1 BTB off, so every jump is found at predecode; the loops never end and Spike stops them
UC_JUMP_TESTS := top_uc_pd_jump top_uc_pd_jump_jal top_uc_pd_jump_straddle
UC_JUMP_VARIANT_top_uc_pd_jump := cj
UC_JUMP_VARIANT_top_uc_pd_jump_jal := jal
UC_JUMP_VARIANT_top_uc_pd_jump_straddle := straddle
$(foreach t,$(UC_JUMP_TESTS),$(eval SPIKE_ARGS_$(t) := --instructions=12000))
$(foreach t,$(UC_JUMP_TESTS),$(eval TRACE_ARGS_$(t) := --cut))
$(foreach t,$(UC_JUMP_TESTS),$(eval ARGS_$(t) := +ready_pct=100 +apb_ctrl=7c +direct_jump_check \
	+min_direct_jumps_uc=300 +min_uc_lines=1 +min_uc_uops=1))

$(PROG_BUILD)/%/uc_jump.S: $(CASES)/gen_uc_jump.py
	@mkdir -p $(@D)
	python3 $< --variant $(UC_JUMP_VARIANT_$*) > $@

$(foreach t,$(UC_JUMP_TESTS),$(eval $(PROG_BUILD)/$(t)/prog.elf: $(PROG_BUILD)/$(t)/uc_jump.S))
$(foreach t,$(EDGE_TESTS),$(if $(PROG_$(t)),$(eval $(call TOP_PROG,$(t)))))
$(foreach t,$(EDGE_TESTS),$(eval $(call TOP_TEST,$(t),$(or $(SHARED_$(t)),$(t)))))

.PHONY: $(addprefix build-,$(EDGE_TESTS)) $(addprefix test-,$(EDGE_TESTS))

# copy-40 loops closed by a JAL, the outcomes of the random branches drawn with generator seed
# SEED: one branch at the start of every 32-byte window (400 executions of warm-up), and branch
# sites 16 bytes apart (1,000); the loops never end, Spike stops them, and the 500 executions of
# the copy branch after warm-up are counted
COPY_JAL_TESTS := top_copy40_jal top_copy40_window_jal
TOP_TESTS += $(COPY_JAL_TESTS)
TESTS += $(COPY_JAL_TESTS)
COPY_JAL_PROG_top_copy40_jal := copyjal_sites_$(SEED)
COPY_JAL_PROG_top_copy40_window_jal := copyjal_window_$(SEED)
SPIKE_ARGS_copyjal_sites_$(SEED) := --instructions=260000
SPIKE_ARGS_copyjal_window_$(SEED) := --instructions=300000
TRACE_ARGS_copyjal_sites_$(SEED) := --cut
TRACE_ARGS_copyjal_window_$(SEED) := --cut
COPY_JAL_ARGS := +copy_count=500 +copy_limit_permille=990 +ready_pct=100 +commit_delay_min=1 \
	+commit_delay_max=1 +apb_final
ARGS_top_copy40_jal := +copy_figure=copy40_jal_accuracy +copy_warm=1000 $(COPY_JAL_ARGS)
ARGS_top_copy40_window_jal := +copy_figure=copy40_window_jal_accuracy +copy_warm=400 $(COPY_JAL_ARGS)

$(PROG_BUILD)/copyjal_%/copy_jal.S: $(CASES)/gen_copy.py
	@mkdir -p $(@D)
	python3 $< --seed $(word 2,$(subst _, ,$*)) --variant $(word 1,$(subst _, ,$*))_jal > $@

$(foreach t,$(COPY_JAL_TESTS),$(eval $(PROG_BUILD)/$(COPY_JAL_PROG_$(t))/prog.elf: \
	$(PROG_BUILD)/$(COPY_JAL_PROG_$(t))/copy_jal.S))
$(foreach t,$(COPY_JAL_TESTS),$(eval $(call TOP_TEST,$(t),$(COPY_JAL_PROG_$(t)))))

.PHONY: $(addprefix build-,$(COPY_JAL_TESTS)) $(addprefix test-,$(COPY_JAL_TESTS))

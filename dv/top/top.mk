TOP_BASE_TESTS := top_smoke top_alu_fp top_rvc top_fusion top_straddle top_calls top_indirect \
	top_illegal top_fencei top_axi_error top_traps top_sv39 top_stream top_branches top_interrupts top_reset top_perf \
	top_noncanon top_regs
UC_TESTS := top_uc_perf top_uc_redirect top_uc_redirect_l0off top_uc_smc top_uc_sfence top_uc_flush \
	top_uc_straddle top_uc_collide top_uc_fuse_split
NOUC_TESTS := $(addsuffix _nouc,$(TOP_BASE_TESTS))
TOP_TESTS := $(TOP_BASE_TESTS) $(UC_TESTS) $(NOUC_TESTS)
TESTS += $(TOP_TESTS)

TOP_BUILD  := $(BUILD)/top
PROG_BUILD := $(BUILD)/progs
CASES      := dv/tests/cases

RV_PREFIX ?= riscv64-unknown-elf-
RV_CFLAGS := -march=rv64gc -mabi=lp64d -nostdlib -nostartfiles -T $(CASES)/link.ld
SPIKE     ?= $(shell python3 -c "import riscv, os; print(os.path.join(os.path.dirname(riscv.__file__), 'data', 'bin', 'spike'))")
SPIKE_MEM ?= 0x80000000:0x100000

TOP_TB_FILES := dv/model/knp_ref_pkg.sv dv/top/knp_tb_pkg.sv dv/top/knp_tb_axi_l2.sv \
	dv/top/knp_tb_ptw.sv dv/top/knp_tb_apb.sv dv/top/knp_tb_backend.sv dv/top/knp_tb_uc.sv \
	dv/top/knp_tb_figures.sv dv/top/tb_top.sv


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
PROG_top_branches   := branches
PROG_top_interrupts := branches
PROG_top_reset      := calls
PROG_top_perf       := perf
PROG_top_noncanon   := noncanon
PROG_top_regs       := regs
PROG_top_uc_perf    := uc_perf
PROG_top_uc_redirect := uc_redirect
PROG_top_uc_smc     := uc_smc
PROG_top_uc_sfence  := uc_sfence
PROG_top_uc_fuse_split := uc_fuse_split

# tests that share another test's program and trace
SHARED_top_uc_redirect_l0off := top_uc_redirect
SHARED_top_uc_flush    := top_calls
SHARED_top_uc_straddle := top_straddle
SHARED_top_uc_collide  := top_branches
$(foreach t,$(TOP_BASE_TESTS),$(eval SHARED_$(t)_nouc := $(t)))

MEM_top_axi_error   := 0x80000000:0x40000,0x80080000:0x40000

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
ARGS_top_sv39       := +priv=1 +satp_mode=8 +satp_ppn=80030 +pmp_open +min_faults=12 \
	+ready_pct=15 +commit_delay_min=20 +commit_delay_max=60
ARGS_top_stream     := +min_repeated_lines=1000
ARGS_top_branches   := +min_mispredicts=100 +min_fused=100
ARGS_top_interrupts := +interrupt_permille=20 +min_interrupts=200 +min_block_start_interrupts=20 \
	+min_fused=100
ARGS_top_reset      := +reset_at=1500
ARGS_top_perf       := +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8
ARGS_top_noncanon   := +min_faults=42 +min_wide_faults=36 +axi_forbid_hi=2000
ARGS_top_regs       := +apb_regs +reset_at=9000 +min_mispredicts=100

# micro-op cache tests, which need knp_uc and its line monitor
UC_COVER := +min_uc_lines=1 +min_uc_uops=1
ARGS_top_uc_perf    := $(UC_COVER) +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8
ARGS_top_uc_redirect := $(UC_COVER) +ready_pct=100 +axi_arready_pct=100 +redirect_delay_max=0 \
	+commit_delay_min=4 +commit_delay_max=8 +min_latency_uc=100
ARGS_top_uc_redirect_l0off := $(ARGS_top_uc_redirect) +apb_ctrl=7e +latency_suffix=_l0_miss
ARGS_top_uc_smc     := $(UC_COVER) +ready_pct=100 +redirect_delay_max=0 +min_fence_i=16 \
	+min_uc_fence_builds=8
ARGS_top_uc_sfence  := $(UC_COVER) +min_sfence_vma=64 +min_uc_sfence_lines=1 +min_uc_sfence_merges=24
ARGS_top_uc_flush   := $(UC_COVER) +apb_uc_flush_every=400 +min_uc_apb_flushes=5 \
	+min_uc_flush_lines=1
ARGS_top_uc_straddle := $(UC_COVER) $(ARGS_top_straddle) +min_uc_straddlers=20
ARGS_top_uc_fuse_split := $(UC_COVER) +min_fused=200
ARGS_top_uc_collide := $(UC_COVER) +redirect_delay_sweep +redirect_delay_max=8 \
	+min_uc_redirects_on_build=1

# every other top-level test again with UC_EN cleared from the first cycle out of reset
$(foreach t,$(TOP_BASE_TESTS),$(eval ARGS_$(t)_nouc := $(ARGS_$(t)) +apb_ctrl=5f))

.PHONY: $(addprefix build-,$(TOP_TESTS)) $(addprefix test-,$(TOP_TESTS))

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
	timeout 120 $(SPIKE) --isa=rv64gc -m$(or $(MEM_$*),$(SPIKE_MEM)) -l --log-commits \
		--log=$(@D)/spike.log $< > $(@D)/spike.out 2>&1
	python3 dv/top/spike_trace.py $(@D)/spike.log $@ \
		--tohost $$($(RV_PREFIX)nm $< | awk '$$3 == "tohost" {print $$1}') \
		--start=$$($(RV_PREFIX)nm $< | awk '$$3 == "s_main" {print $$1}')

# generated programs, one generator seed per test
GEN_TESTS := top_branches top_interrupts
GEN_SEED_top_branches := 1
GEN_SEED_top_interrupts := 2

$(PROG_BUILD)/%/branches.S: $(CASES)/gen_branches.py
	@mkdir -p $(@D)
	python3 $< --seed $(GEN_SEED_$*) > $@

$(foreach t,$(GEN_TESTS),$(eval $(PROG_BUILD)/$(t)/prog.elf: $(PROG_BUILD)/$(t)/branches.S))

define TOP_PROG
$(PROG_BUILD)/$(1)/prog.elf: $(CASES)/$(PROG_$(1)).S
endef
$(foreach t,$(filter-out $(GEN_TESTS),$(TOP_TESTS)),$(if $(PROG_$(t)),$(eval $(call TOP_PROG,$(t)))))

# labels that bound measured windows and slow lines, and a supervisor entry
$(PROG_BUILD)/%/symbols.args: $(PROG_BUILD)/%/prog.elf
	$(RV_PREFIX)nm $< | awk '$$3 ~ /^(chain|call_chain|miss|slow|stream|lat|uc_loop[0-9])_(lo|hi)$$/ \
		{printf "+%s=%s ", $$3, $$1} $$3 == "s_main" {printf "+boot_addr=%s ", $$1}' > $@

define TOP_TEST
build-$(1): $(TOP_BUILD)/tb_top

test-$(1): build-$(1) $(PROG_BUILD)/$(2)/image.hex $(PROG_BUILD)/$(2)/trace.txt \
		$(PROG_BUILD)/$(2)/symbols.args
	$(TOP_BUILD)/tb_top $(RUN_ARGS) +image=$(PROG_BUILD)/$(2)/image.hex \
		+trace=$(PROG_BUILD)/$(2)/trace.txt $$$$(cat $(PROG_BUILD)/$(2)/symbols.args) $(ARGS_$(1))
endef
$(foreach t,$(TOP_TESTS),$(eval $(call TOP_TEST,$(t),$(or $(SHARED_$(t)),$(t)))))

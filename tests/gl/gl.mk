# make gl: the gate-level checks of the release (requirements, "Verification and
# sign-off"), on the flow's netlist of volley_sync (GL_NETLIST, by default the routed
# one of make pnr): reset from X in Icarus with the PDK's cell and macro models, and
# top_e2e in Verilator on the netlist flattened with the cells' Liberty functions.
# Results in $(BUILD)/gl/; the last line is the summary, any failure fails the target.

GL_NETLIST ?= $(BUILD)/pnr/results/ihp-sg13g2/volley_sync/base/6_final.v
GL_OUT := $(BUILD)/gl
GL_TIMEOUT ?= 1800
GL_TEST := top_e2e
GL_MACRO := RM_IHPSG13_1P_2048x64_c2_bm_bist
GL_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GL_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
GL_ICARUS_MODELS = $(GL_CELLS)/verilog/sg13g2_stdcell.v $(GL_CELLS)/verilog/sg13g2_udp.v \
  $(GL_SRAM)/verilog/$(GL_MACRO).v $(GL_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
# Physical-only cells of a routed netlist (fill, decap, antenna diodes; SG13G2 has
# no tap cell): no logic, removed before flattening.
GL_PHYSICAL := t:sg13g2_fill_* t:sg13g2_decap_* t:sg13g2_antennanp
# The one message the PDK's cell models give Icarus: their specify blocks, which
# -gno-specify leaves out anyway. Any other message fails the reset check.
GL_IVL_KNOWN := sorry: ifnone with an edge-sensitive path is not supported
# The top bench on the netlist: the package for the bench's types, the project's
# macro model, the bench without the checker it binds into the RTL.
GL_TOP_SRC = rtl/vs_pkg.sv $(GL_OUT)/gl_flat.v rtl/sim/$(GL_MACRO).sv $(volley_sync_COMMON_SV) \
  $(filter-out tests/top/vs_top_checker.sv,$(top_SRC)) $(volley_sync_CSRC)

.PHONY: gl gl-netlist gl-reset gl-top

gl: gl-netlist
	@rm -f $(GL_OUT)/reset.result $(GL_OUT)/$(GL_TEST).result
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) gl-reset gl-top || true; \
	r=$$(cat $(GL_OUT)/reset.result 2>/dev/null || echo FAIL); \
	t=$$(cat $(GL_OUT)/$(GL_TEST).result 2>/dev/null || echo FAIL); \
	echo "gl: netlist $(GL_NETLIST), run time $$(( $$(date +%s) - start )) s"; \
	echo "gl: reset from X $$([ $$r = PASS ] && echo passed || echo failed);" \
	  "$(GL_TEST) on the netlist $$([ $$t = PASS ] && echo passed || echo failed)"; \
	test $$r = PASS && test $$t = PASS

gl-netlist:
	@test -n "$${PDK_ROOT:-}" || { echo "gl: PDK_ROOT is not set"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "gl: no netlist $(GL_NETLIST): run make pnr first" \
	  "(or name one with GL_NETLIST=...)"; exit 1; }
	@mkdir -p $(GL_OUT)
	@echo "gl: netlist $(GL_NETLIST), $$(grep -c '^ *sg13g2_' $(GL_NETLIST)) cell instances," \
	  "$$(grep -c '^ *$(GL_MACRO) ' $(GL_NETLIST)) macro"

# Every flop and input starts X; the bench prints TEST PASSED only if every output is
# known and at its reset value after rst_n and stays known (tests/gl/tb_gl_reset.sv).
gl-reset: gl-netlist
	@mkdir -p $(GL_OUT)/reset
	@echo FAIL > $(GL_OUT)/reset.result
	@cd $(GL_OUT)/reset && { iverilog -g2012 -gno-specify -o reset.vvp \
	  $(CURDIR)/tests/gl/tb_gl_reset.sv $(abspath $(GL_NETLIST)) $(GL_ICARUS_MODELS) \
	  > iverilog.log 2>&1 || { tail -20 iverilog.log; exit 1; }; }
	@if grep -v '$(GL_IVL_KNOWN)' $(GL_OUT)/reset/iverilog.log; then \
	  echo "gl: iverilog reported the lines above ($(GL_OUT)/reset/iverilog.log)"; exit 1; fi
	@cd $(GL_OUT)/reset && { timeout $(GL_TIMEOUT) vvp -n reset.vvp > reset.log 2>&1; \
	  echo $$? > reset.rc; } || true
	@if [ "$$(cat $(GL_OUT)/reset/reset.rc)" = 0 ] && grep -q '^TEST PASSED' $(GL_OUT)/reset/reset.log \
	  && ! grep -q 'ERROR' $(GL_OUT)/reset/reset.log; \
	  then echo PASS > $(GL_OUT)/reset.result; else grep -m 10 'ERROR\|TEST' $(GL_OUT)/reset/reset.log || true; fi
	@echo "gl reset from X: $$(cat $(GL_OUT)/reset.result) (log: $(GL_OUT)/reset/reset.log)"
	@test "$$(cat $(GL_OUT)/reset.result)" = PASS

# The netlist as plain gates: every cell replaced by its Liberty function, the macro
# kept as an instance for the project's model; no cell may stay unflattened. The
# file is replaced only when it changes, so the bench is rebuilt only then.
$(GL_OUT)/gl_flat.v: gl-netlist
	@yosys -q -l $(GL_OUT)/flatten.log -p "read_liberty -ignore_miss_func \
	  $(GL_CELLS)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
	  read_liberty -lib $(GL_SRAM)/lib/$(GL_MACRO)_typ_1p20V_25C.lib; \
	  read_verilog $(GL_NETLIST); \
	  tee -o $(GL_OUT)/physical.txt select -count $(GL_PHYSICAL); delete $(GL_PHYSICAL); \
	  hierarchy -check -top volley_sync; flatten; opt_clean; \
	  select -assert-none t:sg13g2_*; select -assert-count 1 t:$(GL_MACRO); check -assert; \
	  write_verilog -noattr $(GL_OUT)/gl_flat.new.v" || { tail -20 $(GL_OUT)/flatten.log; exit 1; }
	@echo "gl: flattened, physical-only cells removed: $$(grep -o '[0-9]* objects' $(GL_OUT)/physical.txt)"
	@cmp -s $(GL_OUT)/gl_flat.new.v $@ || mv $(GL_OUT)/gl_flat.new.v $@

# top_e2e as make test runs it (same plusargs and seed), on the netlist.
$(GL_OUT)/top/Vtb_top: $(GL_OUT)/gl_flat.v $(GL_TOP_SRC) $(volley_sync_CHDR)
	@mkdir -p $(GL_OUT)/top
	@echo "gl: build the top bench on the netlist"
	@$(VERILATOR) $(VFLAGS_BASE) -DGATE_LEVEL --Mdir $(GL_OUT)/top --top-module tb_top \
	  -CFLAGS "-O2 $(addprefix -I$(CURDIR)/,$(volley_sync_CINC))" \
	  $(GL_TOP_SRC) > $(GL_OUT)/top/build.log 2>&1 || { tail -40 $(GL_OUT)/top/build.log; exit 1; }

gl-top: $(GL_OUT)/top/Vtb_top
	@mkdir -p $(GL_OUT)/$(GL_TEST)
	@cd $(GL_OUT)/$(GL_TEST) && { timeout $(GL_TIMEOUT) ../top/Vtb_top $(RUN_ARGS) \
	  +verilator+seed+$(or $($(GL_TEST)_SEED),1) $($(GL_TEST)_ARGS) > $(GL_TEST).log 2>&1; \
	  echo $$? > $(GL_TEST).rc; } || true
	@if [ "$$(cat $(GL_OUT)/$(GL_TEST)/$(GL_TEST).rc)" = 0 ] && \
	  grep -q '^TEST PASSED' $(GL_OUT)/$(GL_TEST)/$(GL_TEST).log; \
	  then echo PASS > $(GL_OUT)/$(GL_TEST).result; else echo FAIL > $(GL_OUT)/$(GL_TEST).result; \
	  grep -m 10 'ERROR\|TEST FAILED' $(GL_OUT)/$(GL_TEST)/$(GL_TEST).log || true; fi
	@echo "gl $(GL_TEST) on the netlist: $$(cat $(GL_OUT)/$(GL_TEST).result)" \
	  "(log: $(GL_OUT)/$(GL_TEST)/$(GL_TEST).log)"
	@test "$$(cat $(GL_OUT)/$(GL_TEST).result)" = PASS

# make gl-<block>: the gate-level checks of the release (requirements, "Verification and
# sign-off") on the flow's netlist of a block (<block>_GL_NETLIST, by default the routed
# one of make pnr-<block>): reset from X in Icarus with the PDK's cell and macro models,
# and one top-level test in Verilator on the netlist flattened with the cells' Liberty
# functions. make gl is gl-volley_sync. Results in $(BUILD)/gl/<block>/; the last line is
# the summary, any failure fails the target.

GL_BLOCKS := volley_sync fft_framer agc_loop
GL_TIMEOUT ?= 1800
# The C++ optimization of the benches on a netlist: the flattened netlist is one large
# unit of straight-line code (fft_framer's bench on it: 11 minutes at -O1 beside other
# builds, unfinished after 50 at -O2).
GL_COPT ?= -O1
GL_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
GL_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Per block: the top-level test run on the netlist (as make test runs it: its bench,
# plusargs and seed), bench files left out (checkers bound into the RTL), the package
# of the bench's types, the configuration type and default (the netlist has no
# parameters: a bench that asks for another configuration stops), the macros, and the
# reset check: volley_sync's own bench, or the pin-level bench of the companions with
# the outputs that carry data rather than control (allowed unknown), each with its reason.
volley_sync_GL_TEST := top_e2e
volley_sync_GL_NO_SRC := tests/top/vs_top_checker.sv
volley_sync_GL_PKG := rtl/vs_pkg.sv
volley_sync_GL_CFG := vs_pkg::vs_cfg_t vs_pkg::VS_CFG_DEFAULT
volley_sync_GL_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist
volley_sync_GL_RESET_TB := tests/gl/tb_gl_reset.sv

fft_framer_GL_TEST := ff_top_frames
fft_framer_GL_PKG := rtl/fft_framer/ff_pkg.sv
fft_framer_GL_CFG := ff_pkg::ff_cfg_t ff_pkg::FF_CFG_DEFAULT
fft_framer_GL_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist
fft_framer_GL_RESET_TB := tests/gl/tb_gl_reset_pins.sv
fft_framer_GL_DATA :=

agc_loop_GL_TEST := agc_top_bittrue
agc_loop_GL_PKG := rtl/agc_loop/agc_pkg.sv
agc_loop_GL_CFG := agc_pkg::agc_cfg_t agc_pkg::AGC_CFG_DEFAULT
agc_loop_GL_MACROS :=
agc_loop_GL_RESET_TB := tests/gl/tb_gl_reset_pins.sv
agc_loop_GL_DATA :=

gl_netlist_default = $(BUILD)/$(if $(filter volley_sync,$(1)),pnr,pnr-$(1))/results/ihp-sg13g2/$(1)/base/6_final.v
$(foreach b,$(GL_BLOCKS),$(eval $(b)_GL_NETLIST ?= $(call gl_netlist_default,$(b))))

# Physical-only cells of a routed netlist (fill, decap, antenna diodes; SG13G2 has
# no tap cell): no logic, removed before flattening.
GL_PHYSICAL := t:sg13g2_fill_* t:sg13g2_decap_* t:sg13g2_antennanp
# The one message the PDK's cell models give Icarus: their specify blocks, which
# -gno-specify leaves out anyway. Any other message fails the reset check.
GL_IVL_KNOWN := sorry: ifnone with an edge-sensitive path is not supported

.PHONY: gl $(foreach b,$(GL_BLOCKS),gl-$(b) gl-$(b)-netlist gl-$(b)-reset gl-$(b)-top)
gl: gl-volley_sync

define GL_RULES
GL_OUT_$(1) := $(BUILD)/gl/$(1)
GL_BENCH_$(1) = $$($$($(1)_GL_TEST)_BENCH)
GL_MODELS_$(1) = $$(GL_CELLS)/verilog/sg13g2_stdcell.v $$(GL_CELLS)/verilog/sg13g2_udp.v \
  $$(foreach m,$$($(1)_GL_MACROS),$$(GL_SRAM)/verilog/$$(m).v) \
  $$(if $$($(1)_GL_MACROS),$$(GL_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v)
# The top bench on the netlist: the package for the bench's types, the netlist, the
# project's macro models, the bench as make test builds it (bound checkers left out).
GL_TOP_SRC_$(1) = $$($(1)_GL_PKG) $$(GL_OUT_$(1))/gl_flat.v \
  $$(foreach m,$$($(1)_GL_MACROS),rtl/sim/$$(m).sv) $$($(1)_COMMON_SV) \
  $$(filter-out $$($(1)_GL_NO_SRC),$$($$(GL_BENCH_$(1))_SRC)) $$($(1)_CSRC)

gl-$(1): gl-$(1)-netlist
	@rm -f $$(GL_OUT_$(1))/reset.result $$(GL_OUT_$(1))/top.result
	@start=$$$$(date +%s); \
	$$(MAKE) --no-print-directory -k -j $$(JOBS) gl-$(1)-reset gl-$(1)-top || true; \
	r=$$$$(cat $$(GL_OUT_$(1))/reset.result 2>/dev/null || echo FAIL); \
	t=$$$$(cat $$(GL_OUT_$(1))/top.result 2>/dev/null || echo FAIL); \
	echo "gl $(1): netlist $$($(1)_GL_NETLIST), run time $$$$(( $$$$(date +%s) - start )) s"; \
	echo "gl $(1): reset from X $$$$([ $$$$r = PASS ] && echo passed || echo failed);" \
	  "$$($(1)_GL_TEST) on the netlist $$$$([ $$$$t = PASS ] && echo passed || echo failed)"; \
	test $$$$r = PASS && test $$$$t = PASS

gl-$(1)-netlist:
	@test -n "$$$${PDK_ROOT:-}" || { echo "gl: PDK_ROOT is not set"; exit 1; }
	@test -f $$($(1)_GL_NETLIST) || { echo "gl: no netlist $$($(1)_GL_NETLIST): run make" \
	  "pnr-$(1) first (or name one with $(1)_GL_NETLIST=...)"; exit 1; }
	@mkdir -p $$(GL_OUT_$(1))
	@echo "gl $(1): netlist $$($(1)_GL_NETLIST), $$$$(grep -c '^ *sg13g2_' $$($(1)_GL_NETLIST))" \
	  "cell instances, $$$$(grep -c '^ *RM_IHPSG13_' $$($(1)_GL_NETLIST) || true) macros"

# Every flop and input starts X; the bench prints TEST PASSED only if the outputs are
# known as it requires (tests/gl/tb_gl_reset*.sv). The companions' bench reaches the
# block through a wrapper generated from the netlist's ports (tests/gl/gl_ports.awk).
gl-$(1)-reset: gl-$(1)-netlist
	@mkdir -p $$(GL_OUT_$(1))/reset
	@echo FAIL > $$(GL_OUT_$(1))/reset.result
	@if [ $$($(1)_GL_RESET_TB) = tests/gl/tb_gl_reset_pins.sv ]; then \
	  awk -v top=$$($(1)_TOP) -v data="$$($(1)_GL_DATA)" -v wrap_file=$$(GL_OUT_$(1))/reset/gl_dut.v \
	    -v ports_file=$$(GL_OUT_$(1))/reset/gl_ports.vh -f tests/gl/gl_ports.awk $$($(1)_GL_NETLIST); fi
	@cd $$(GL_OUT_$(1))/reset && { iverilog -g2012 -gno-specify -I. -o reset.vvp \
	  $$(CURDIR)/$$($(1)_GL_RESET_TB) $$(if $$(filter tests/gl/tb_gl_reset_pins.sv,$$($(1)_GL_RESET_TB)),gl_dut.v) \
	  $$(abspath $$($(1)_GL_NETLIST)) $$(GL_MODELS_$(1)) \
	  > iverilog.log 2>&1 || { tail -20 iverilog.log; exit 1; }; }
	@if grep -v '$$(GL_IVL_KNOWN)' $$(GL_OUT_$(1))/reset/iverilog.log; then \
	  echo "gl: iverilog reported the lines above ($$(GL_OUT_$(1))/reset/iverilog.log)"; exit 1; fi
	@cd $$(GL_OUT_$(1))/reset && { timeout $$(GL_TIMEOUT) vvp -n reset.vvp > reset.log 2>&1; \
	  echo $$$$? > reset.rc; } || true
	@if [ "$$$$(cat $$(GL_OUT_$(1))/reset/reset.rc)" = 0 ] && grep -q '^TEST PASSED' $$(GL_OUT_$(1))/reset/reset.log \
	  && ! grep -q 'ERROR' $$(GL_OUT_$(1))/reset/reset.log; then echo PASS > $$(GL_OUT_$(1))/reset.result; \
	  else grep -m 20 -A8 'ERROR\|TEST' $$(GL_OUT_$(1))/reset/reset.log | head -40 || true; fi
	@echo "gl $(1) reset from X: $$$$(cat $$(GL_OUT_$(1))/reset.result) (log: $$(GL_OUT_$(1))/reset/reset.log)"
	@test "$$$$(cat $$(GL_OUT_$(1))/reset.result)" = PASS

# The netlist as plain gates: every cell replaced by its Liberty function, the macros
# kept as instances for the project's models; no cell may stay unflattened. The top
# module takes the bench's configuration parameter and stops unless it is the
# default. The file is replaced only when it changes, so the bench is rebuilt only then.
$$(GL_OUT_$(1))/gl_flat.v: gl-$(1)-netlist
	@yosys -q -l $$(GL_OUT_$(1))/flatten.log -p "read_liberty -ignore_miss_func \
	  $$(GL_CELLS)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
	  $$(foreach m,$$($(1)_GL_MACROS),read_liberty -lib $$(GL_SRAM)/lib/$$(m)_typ_1p20V_25C.lib;) \
	  read_verilog $$($(1)_GL_NETLIST); \
	  tee -o $$(GL_OUT_$(1))/physical.txt select -count $$(GL_PHYSICAL); delete $$(GL_PHYSICAL); \
	  hierarchy -check -top $$($(1)_TOP); flatten; opt_clean; \
	  select -assert-none t:sg13g2_*; $$(foreach m,$$($(1)_GL_MACROS),select -assert-min 1 t:$$(m);) check -assert; \
	  write_verilog -noattr $$(GL_OUT_$(1))/gl_flat.new.v" || { tail -20 $$(GL_OUT_$(1))/flatten.log; exit 1; }
	@echo "gl $(1): flattened, physical-only cells removed: $$$$(grep -o '[0-9]* objects' $$(GL_OUT_$(1))/physical.txt)"
	@sed -i -e '0,/^module $$($(1)_TOP)(/s//module $$($(1)_TOP) #(parameter $$(word 1,$$($(1)_GL_CFG)) CFG = $$(word 2,$$($(1)_GL_CFG))) (/' \
	  -e 's/^endmodule/  initial if (CFG != $$(word 2,$$($(1)_GL_CFG))) $$$$fatal(1, "the netlist is the default configuration");\nendmodule/' \
	  $$(GL_OUT_$(1))/gl_flat.new.v
	@grep -q '^module $$($(1)_TOP) #(parameter' $$(GL_OUT_$(1))/gl_flat.new.v || \
	  { echo "gl $(1): no module $$($(1)_TOP) in the flattened netlist"; exit 1; }
	@cmp -s $$(GL_OUT_$(1))/gl_flat.new.v $$@ || mv $$(GL_OUT_$(1))/gl_flat.new.v $$@

$$(GL_OUT_$(1))/top/Vtb: $$(GL_OUT_$(1))/gl_flat.v $$(GL_TOP_SRC_$(1)) $$($(1)_CHDR)
	@test -n "$$(GL_BENCH_$(1))" || { echo "gl $(1): no bench for test $$($(1)_GL_TEST)"; exit 1; }
	@mkdir -p $$(GL_OUT_$(1))/top
	@echo "gl $(1): build $$(GL_BENCH_$(1)) on the netlist"
	@$$(VERILATOR) $$(VFLAGS_BASE) $$($$(GL_BENCH_$(1))_FLAGS) -DGATE_LEVEL --Mdir $$(GL_OUT_$(1))/top \
	  --top-module $$($$(GL_BENCH_$(1))_TOP) -o Vtb \
	  -CFLAGS "$$(GL_COPT) $$(addprefix -I$$(CURDIR)/,$$($(1)_CINC))" \
	  $$(GL_TOP_SRC_$(1)) > $$(GL_OUT_$(1))/top/build.log 2>&1 || { tail -40 $$(GL_OUT_$(1))/top/build.log; exit 1; }

gl-$(1)-top: $$(GL_OUT_$(1))/top/Vtb
	@mkdir -p $$(GL_OUT_$(1))/$$($(1)_GL_TEST)
	@echo FAIL > $$(GL_OUT_$(1))/top.result
	@cd $$(GL_OUT_$(1))/$$($(1)_GL_TEST) && { timeout $$(GL_TIMEOUT) ../top/Vtb $$(RUN_ARGS) \
	  +verilator+seed+$$(or $$($$($(1)_GL_TEST)_SEED),1) $$($$($(1)_GL_TEST)_ARGS) > test.log 2>&1; \
	  echo $$$$? > test.rc; } || true
	@if [ "$$$$(cat $$(GL_OUT_$(1))/$$($(1)_GL_TEST)/test.rc)" = 0 ] && \
	  grep -q '^TEST PASSED' $$(GL_OUT_$(1))/$$($(1)_GL_TEST)/test.log; \
	  then echo PASS > $$(GL_OUT_$(1))/top.result; \
	  else grep -m 10 'ERROR\|TEST FAILED\|Error\|fatal' $$(GL_OUT_$(1))/$$($(1)_GL_TEST)/test.log || true; fi
	@echo "gl $(1) $$($(1)_GL_TEST) on the netlist: $$$$(cat $$(GL_OUT_$(1))/top.result)" \
	  "(log: $$(GL_OUT_$(1))/$$($(1)_GL_TEST)/test.log)"
	@test "$$$$(cat $$(GL_OUT_$(1))/top.result)" = PASS
endef
$(foreach b,$(GL_BLOCKS),$(eval $(call GL_RULES,$(b))))

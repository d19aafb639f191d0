# Tool commands of the flow

VERILATOR ?= verilator
SLANG ?= slang

# Lint with Verilator and slang
# $(1): build
define flow_lint
	@mkdir -p $(BUILD_DIR)/lint
	@echo "lint: verilator -Wall, $(1) build"
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/pgw_$(1).f -f rtl/pgw_sim_models.f \
	  --top-module pgw_top 2>&1 | tee $(BUILD_DIR)/lint/$(1).verilator.log
	@! grep -q '^%Warning' $(BUILD_DIR)/lint/$(1).verilator.log
	@echo "lint: slang, $(1) build"
	$(SLANG) -f rtl/pgw_$(1).f -f rtl/pgw_sim_models.f --top pgw_top -q -Wextra -Werror \
	  2>&1 | tee $(BUILD_DIR)/lint/$(1).slang.log
	@! grep -q -i 'warning' $(BUILD_DIR)/lint/$(1).slang.log
	@echo "lint: $(1) build clean"
endef

# Check that every waiver line gives its reason
define flow_lint_waivers
	@echo "lint: waiver reasons in rtl/lint_waivers.vlt"
	@! grep -n -E '^[[:space:]]*lint_off' rtl/lint_waivers.vlt | grep -v '//[[:space:]]*[[:alnum:]]'
endef

# Synthesis lint of the whole design
# $(1): build
define flow_elab
	@echo "elab: synthesis lint, $(1) build"
	bash tools/elab.sh $(1) $(BUILD_DIR)/elab/$(1)
endef

# Synthesis and timing of one build
# $(1): build
define flow_synth
	@echo "synth: synthesis and timing, $(1) build"
	bash tools/synth.sh $(1) $(BUILD_DIR)/synth/$(1)
endef

# Synthesis and layout of one build
# $(1): build
define flow_pnr
	@echo "pnr: synthesis and layout, $(1) build"
	bash tools/pnr.sh $(1)
endef

# Equivalence of the routed netlist of one build
# $(1): build
define flow_equiv
	@echo "equiv: routed netlist against RTL, $(1) build"
	bash tools/equiv.sh $(1)
endef

# Netlist simulation of one test row
# $(1): test name in dv/tests/tests.txt
define flow_gls
	@echo "gls: synthesized netlist, test $(1)"
	bash tools/gls.sh $(1)
endef

# Tool versions
define flow_versions
	@bash tools/check_tools.sh
endef

# Layout of units on ASAP7, one unit at a time

PNR := tools/pnr.sh
PNR_CONFIG := syn/pnr/config.mk
PNR_REPORT := syn/pnr/report.py
PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_UNITS ?= out ctl ingest state_buf search_expand qr_scale qr_noise rsqrt lll_lovasz search_centre search_count \
  qr_column_row lll_sr_lane lll_rot_lane search_rotate_lane lll_sr lll_rot

# Instances laid out: top, sources, utilization in percent, height over width and placement density
PNR_TOP_out := tdm_out_tb_top
PNR_TOP_ctl := tdm_ctl_tb_top
PNR_TOP_ingest := tdm_ingest_tb_top
PNR_TOP_state_buf := tdm_state_buf_tb_top
PNR_TOP_search_expand := tdm_search_expand
PNR_FILES_search_expand := $(BASE_FILES) $(COMMON_FILES) rtl/search/tdm_search_pkg.sv rtl/search/tdm_search_expand.sv
PNR_GROUP_search_expand := search_expand:tdm_search_expand:
PNR_TOP_qr_scale := tdm_qr_scale
PNR_FILES_qr_scale := $(BASE_FILES) $(COMMON_FILES) rtl/qr/tdm_qr_product.sv rtl/qr/tdm_qr_scale.sv
PNR_GROUP_qr_scale := qr_scale:tdm_qr_scale:
PNR_TOP_qr_noise := tdm_qr_noise
PNR_FILES_qr_noise := $(BASE_FILES) $(COMMON_FILES) rtl/qr/tdm_qr_product.sv rtl/qr/tdm_qr_noise.sv
PNR_GROUP_qr_noise := qr_noise:tdm_qr_noise:
PNR_TOP_rsqrt := tdm_rsqrt
PNR_FILES_rsqrt := $(COMMON_FILES)
PNR_GROUP_rsqrt := rsqrt:tdm_rsqrt:
PNR_TOP_lll_lovasz := tdm_lll_lovasz
PNR_FILES_lll_lovasz := $(BASE_FILES) $(COMMON_FILES) rtl/lll/tdm_lll_lovasz.sv
PNR_GROUP_lll_lovasz := lll_lovasz:tdm_lll_lovasz:
PNR_TOP_search_centre := tdm_search_centre
PNR_FILES_search_centre := $(BASE_FILES) $(COMMON_FILES) rtl/search/tdm_search_pkg.sv rtl/search/tdm_search_centre.sv
PNR_GROUP_search_centre := search_centre:tdm_search_centre:
PNR_TOP_search_count := tdm_search_count
PNR_FILES_search_count := $(BASE_FILES) $(COMMON_FILES) rtl/search/tdm_search_pkg.sv rtl/search/tdm_search_count.sv
PNR_GROUP_search_count := search_count:tdm_search_count:
PNR_TOP_qr_column_row := tdm_qr_column_row
PNR_FILES_qr_column_row := $(BASE_FILES) $(COMMON_FILES) rtl/qr/tdm_qr_product.sv rtl/qr/tdm_qr_compress.sv \
  rtl/qr/tdm_qr_column_row.sv
PNR_GROUP_qr_column_row := qr_column_row:tdm_qr_column_row:
PNR_TOP_lll_sr_lane := tdm_lll_sr_lane
PNR_FILES_lll_sr_lane := $(BASE_FILES) $(COMMON_FILES) rtl/lll/tdm_lll_sr_lane.sv
PNR_GROUP_lll_sr_lane := lll_sr_lane:tdm_lll_sr_lane:
PNR_TOP_lll_rot_lane := tdm_lll_rot_lane
PNR_FILES_lll_rot_lane := $(BASE_FILES) $(COMMON_FILES) rtl/lll/tdm_lll_rot_lane.sv
PNR_GROUP_lll_rot_lane := lll_rot_lane:tdm_lll_rot_lane:
PNR_TOP_search_rotate_lane := tdm_search_rotate_lane
PNR_FILES_search_rotate_lane := $(BASE_FILES) $(COMMON_FILES) rtl/search/tdm_search_rotate_lane.sv
PNR_GROUP_search_rotate_lane := search_rotate_lane:tdm_search_rotate_lane:
PNR_TOP_lll_sr := tdm_lll_sr_layout
PNR_FILES_lll_sr := $(BASE_FILES) $(COMMON_FILES) rtl/lll/tdm_lll_sr_lane.sv rtl/lll/tdm_lll_sr.sv syn/pnr/tdm_lll_sr_layout.sv
PNR_GROUP_lll_sr := lll_sr:tdm_lll_sr_layout:
PNR_TOP_lll_rot := tdm_lll_rot_layout
PNR_FILES_lll_rot := $(BASE_FILES) $(COMMON_FILES) rtl/lll/tdm_lll_rot_lane.sv rtl/lll/tdm_lll_rot.sv syn/pnr/tdm_lll_rot_layout.sv
PNR_GROUP_lll_rot := lll_rot:tdm_lll_rot_layout:
PNR_UTILIZATION_ingest := 30
PNR_UTILIZATION_state_buf := 20
PNR_ASPECT_state_buf := 2.5

# Lanes and rows of the LLR unit
PNR_UNITS += llr_gain llr_map llr_error llr_sum llr_energy
PNR_TOP_llr_gain := tdm_llr_gain
PNR_FILES_llr_gain := $(BASE_FILES) rtl/llr/tdm_llr_gain.sv
PNR_GROUP_llr_gain := llr_gain:tdm_llr_gain:
PNR_TOP_llr_map := tdm_llr_map
PNR_FILES_llr_map := $(BASE_FILES) rtl/llr/tdm_llr_map.sv
PNR_GROUP_llr_map := llr_map:tdm_llr_map:
PNR_TOP_llr_error := tdm_llr_error
PNR_FILES_llr_error := $(BASE_FILES) rtl/llr/tdm_llr_error.sv
PNR_GROUP_llr_error := llr_error:tdm_llr_error:
PNR_TOP_llr_sum := tdm_llr_sum
PNR_FILES_llr_sum := $(BASE_FILES) rtl/llr/tdm_llr_sum.sv
PNR_GROUP_llr_sum := llr_sum:tdm_llr_sum:
PNR_TOP_llr_energy := tdm_llr_energy
PNR_FILES_llr_energy := $(BASE_FILES) rtl/llr/tdm_llr_energy.sv
PNR_GROUP_llr_energy := llr_energy:tdm_llr_energy:

# Adder trees of the QR column, and the channel load with its scale products
PNR_UNITS += qr_column_tree qr_load
PNR_TOP_qr_column_tree := tdm_qr_column_tree
PNR_FILES_qr_column_tree := $(BASE_FILES) rtl/qr/tdm_qr_column_tree.sv
PNR_GROUP_qr_column_tree := qr_column_tree:tdm_qr_column_tree:
PNR_TOP_qr_load := tdm_qr_load
PNR_FILES_qr_load := $(BASE_FILES) rtl/qr/tdm_qr_product.sv rtl/qr/tdm_qr_load.sv
PNR_GROUP_qr_load := qr_load:tdm_qr_load:

# Parts without a multiplier, with stand-ins for the lanes and rows laid out above
PNR_STAND_IN := syn/pnr/stand_in
PNR_UNITS += search_rotate llr_metric llr_soft llr_bank
PNR_TOP_search_rotate := tdm_search_rotate_layout
PNR_FILES_search_rotate := $(BASE_FILES) rtl/search/tdm_search_fe_bank.sv rtl/search/tdm_search_rotate.sv \
  $(PNR_STAND_IN)/tdm_search_rotate_lane.sv syn/pnr/tdm_search_rotate_layout.sv
PNR_GROUP_search_rotate := search_rotate:tdm_search_rotate_layout:
PNR_TOP_llr_metric := tdm_llr_metric_layout
PNR_FILES_llr_metric := $(BASE_FILES) rtl/llr/tdm_llr_metric.sv rtl/llr/tdm_llr_lane.sv \
  $(addprefix $(PNR_STAND_IN)/,tdm_llr_map.sv tdm_llr_error.sv tdm_llr_energy.sv tdm_llr_sum.sv) \
  syn/pnr/tdm_llr_metric_layout.sv
PNR_GROUP_llr_metric := llr_metric:tdm_llr_metric_layout:
PNR_TOP_llr_soft := tdm_llr_soft_layout
PNR_FILES_llr_soft := $(BASE_FILES) rtl/llr/tdm_llr_soft.sv $(PNR_STAND_IN)/tdm_llr_gain.sv syn/pnr/tdm_llr_soft_layout.sv
PNR_GROUP_llr_soft := llr_soft:tdm_llr_soft_layout:
PNR_TOP_llr_bank := tdm_llr_bank
PNR_FILES_llr_bank := $(BASE_FILES) rtl/llr/tdm_llr_bank.sv
PNR_GROUP_llr_bank := llr_bank:tdm_llr_bank:
PNR_UTILIZATION_llr_bank := 10

# Sort, merges and result gathering of one search stage
PNR_UNITS += search_select search_gather
PNR_TOP_search_select := tdm_search_select
PNR_FILES_search_select := $(BASE_FILES) rtl/search/tdm_search_pkg.sv rtl/search/tdm_search_sort8.sv \
  rtl/search/tdm_search_merge.sv rtl/search/tdm_search_select.sv
PNR_GROUP_search_select := search_select:tdm_search_select:
PNR_TOP_search_gather := tdm_search_gather
PNR_FILES_search_gather := $(BASE_FILES) $(COMMON_FILES) rtl/search/tdm_search_pkg.sv rtl/search/tdm_search_gather.sv
PNR_GROUP_search_gather := search_gather:tdm_search_gather:
PNR_UTILIZATION_search_gather := 35
PNR_ASPECT_search_gather := 2
PNR_HOLD_BUFFERS_search_gather := 100

pnr_files = $(or $(PNR_FILES_$(1)),$(call shipped_files,tdm_$(1)))
pnr_group = $(or $(PNR_GROUP_$(1)),$(1):tdm_$(1):)

# Layout of one unit, and the report of every unit
pnr_command = nice $(PNR) --unit $(1) --top $(PNR_TOP_$(1)) --out $(PNR_BUILD)/$(1) --config $(PNR_CONFIG) \
  --sdc $(SYNTH_SDC) --cores $(PNR_CORES) --utilization $(or $(PNR_UTILIZATION_$(1)),40) \
  --aspect $(or $(PNR_ASPECT_$(1)),1) --density $(or $(PNR_DENSITY_$(1)),0.6) \
  $(if $(PNR_HOLD_BUFFERS_$(1)),--hold-buffers $(PNR_HOLD_BUFFERS_$(1))) \
  --define $(MACRO_DEFINE) --models $(MACRO_MODELS) --group '$(call pnr_group,$(1))' -- $(call pnr_files,$(1))
pnr_report_command = mkdir -p $(PNR_BUILD) && python3 $(PNR_REPORT) $(addprefix $(PNR_BUILD)/,$(PNR_UNITS)) \
  > $(PNR_BUILD)/summary.txt

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@echo "layout: $(PNR_UNITS)"
	@status=0; \
	$(foreach unit,$(PNR_UNITS),$(call pnr_command,$(unit)) || status=1;) \
	$(pnr_report_command) || status=1; \
	cat $(PNR_BUILD)/summary.txt; \
	exit $$status

pnr-report:
	@status=0; \
	$(pnr_report_command) || status=1; \
	cat $(PNR_BUILD)/summary.txt; \
	exit $$status

define pnr_rule
pnr-$(1):
	@$(call pnr_command,$(1))
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rule,$(unit))))

# Gate-level runs of the synthesized netlists that fit the simulator
PNR_GATE := tools/gate.sh
PNR_GATE_UNITS ?= out ctl ingest state_buf
PNR_GATE_PATH_out := dv/unit/out:dv/unit/ctl
PNR_GATE_PATH_ctl := dv/unit/ctl
PNR_GATE_PATH_ingest := dv/unit/ingest
PNR_GATE_PATH_state_buf := dv/unit/state_buf

# Cases run on the netlist and the macro models, where the unit has them. The header copy case of the
# state buffer reads storage inside the unit, which the netlist no longer has.
PNR_GATE_FILTER_ingest := test_normal_jobs|test_channel_runs_ahead
PNR_GATE_FILTER_state_buf := test_random_traffic|test_read_pressure|test_slow_reader|test_abort
PNR_GATE_MODELS_ingest := $(MACRO_MODELS)
PNR_GATE_MODELS_state_buf := $(MACRO_MODELS)

pnr_gate_command = nice $(PNR_GATE) --top $(PNR_TOP_$(1)) --netlist $(PNR_BUILD)/$(1)/syn/$(PNR_TOP_$(1)).v \
  --out $(PNR_BUILD)/$(1)/gate --module test_$(1) --pythonpath $(PNR_GATE_PATH_$(1)) \
  --reset-tb dv/unit/$(1)/tdm_$(1)_gate_reset_tb.sv $(if $(PNR_GATE_FILTER_$(1)),--filter '$(PNR_GATE_FILTER_$(1))') \
  -- rtl/pkg/tdm_pkg.sv $(PNR_GATE_MODELS_$(1))

.PHONY: pnr-gate $(addprefix pnr-gate-,$(PNR_GATE_UNITS))

pnr-gate:
	@status=0; \
	$(foreach unit,$(PNR_GATE_UNITS),$(call pnr_gate_command,$(unit)) || status=1;) \
	exit $$status

define pnr_gate_rule
pnr-gate-$(1):
	@$(call pnr_gate_command,$(1))
endef
$(foreach unit,$(PNR_GATE_UNITS),$(eval $(call pnr_gate_rule,$(unit))))

# Netlists of the large units and of the whole design, outside CI. Each unit is synthesized alone
# through its testbench top, and the search pipeline at the size of its small test.
GATE_BUILD := $(BUILD)/gate
GATE_THREADS ?= 2
GATE_UNITS ?= qr lll llr search_pipe
GATE_TOP_qr := tdm_qr_tb_top
GATE_TOP_lll := tdm_lll_tb_top
GATE_TOP_llr := tdm_llr_tb_top
GATE_TOP_search_pipe := tdm_search_pipe_tb_top
GATE_MODULE_qr := test_qr
GATE_MODULE_lll := test_lll
GATE_MODULE_llr := test_llr
GATE_MODULE_search_pipe := test_search_pipe
GATE_PATH_qr := dv/unit/qr:dv/model
GATE_PATH_lll := dv/unit/lll:dv/model
GATE_PATH_llr := dv/unit/llr:dv/model
GATE_PATH_search_pipe := dv/unit/stages:dv/model
GATE_PARAMS_search_pipe := LEVELS=4 M_MAX=2

# Cases run on the unit netlists. A netlist simulates a few cycles a second on a shared machine, so
# each unit runs its shorter cases with signed operands of both signs and saturation.
GATE_FILTER_qr ?= test_saturation|test_recompute
GATE_FILTER_lll ?= test_half_correction
GATE_FILTER_llr ?= test_full_scale_metrics|test_gain_extremes
GATE_FILTER_search_pipe ?= test_layers_and_modulations|test_saturation|test_ties_and_halves

gate_files = $(if $(filter search_pipe,$(1)),$(call synth_files,search_pipe),$(call shipped_files,tdm_$(1)))
gate_group = $(if $(filter search_pipe,$(1)),search_pipe:tdm_search_pipe:,$(1):tdm_$(1):)
gate_netlist = $(GATE_BUILD)/$(1)/syn/$(GATE_TOP_$(1)).v

gate_synth_command = nice $(SYNTH) --top $(GATE_TOP_$(1)) --out $(GATE_BUILD)/$(1)/syn --sdc $(SYNTH_SDC) \
  --define $(MACRO_DEFINE) --models $(MACRO_MODELS) --threads $(GATE_THREADS) --group '$(call gate_group,$(1))' \
  $(addprefix --param ,$(GATE_PARAMS_$(1))) -- $(call gate_files,$(1))
gate_unit_command = nice $(PNR_GATE) --top $(GATE_TOP_$(1)) --netlist $(call gate_netlist,$(1)) \
  --out $(GATE_BUILD)/$(1)/run --module $(GATE_MODULE_$(1)) --pythonpath $(GATE_PATH_$(1)) \
  $(if $(GATE_FILTER_$(1)),--filter '$(GATE_FILTER_$(1))') -- rtl/pkg/tdm_pkg.sv $(MACRO_MODELS)

.PHONY: gate-units $(addprefix gate-synth-,$(GATE_UNITS)) $(addprefix gate-,$(GATE_UNITS))

gate-units:
	@status=0; \
	$(foreach unit,$(GATE_UNITS),$(call gate_synth_command,$(unit)) && $(call gate_unit_command,$(unit)) || status=1;) \
	exit $$status

define gate_unit_rule
gate-synth-$(1):
	@$(call gate_synth_command,$(1))

gate-$(1):
	@$(call gate_unit_command,$(1))
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_unit_rule,$(unit))))

# Whole design from the netlist of make synth: the short top-level test and the reset check
GATE_TOP_NETLIST := $(SYNTH_BUILD)/tdm_top/tdm_top.v
GATE_TOP_FILTER ?= test_gate_short$$
GATE_TOP_THREADS ?= 1
gate_top_command = nice $(PNR_GATE) --top tdm_top --netlist $(GATE_TOP_NETLIST) --threads $(GATE_TOP_THREADS)

.PHONY: gate-top gate-top-reset

gate-top:
	@$(gate_top_command) --out $(GATE_BUILD)/top --module test_top_gate --pythonpath dv/top:dv/model:dv/unit/common \
	  --filter '$(GATE_TOP_FILTER)' -- rtl/pkg/tdm_pkg.sv $(MACRO_MODELS)

gate-top-reset:
	@$(gate_top_command) --out $(GATE_BUILD)/top_reset --reset-tb dv/top/tdm_top_gate_reset_tb.sv \
	  -- rtl/pkg/tdm_pkg.sv $(MACRO_MODELS)

# The short case as a plain testbench, which needs no cocotb access. The model writes the register
# steps, stream beats and expected LLR beats of the case to files that the testbench reads.
GATE_TOP_CASE ?= short
GATE_TOP_CASE_DIR := $(GATE_BUILD)/top_sv/$(GATE_TOP_CASE)
GATE_TOP_MEMORY_MB ?= 12000
GATE_TOP_REPORT_SECONDS ?= 60
gate_top_sv_command = $(PNR_GATE) --top tdm_top --threads $(GATE_TOP_THREADS) --tb dv/top/tdm_top_gate_tb.sv \
  --plusarg +case_dir=$(GATE_TOP_CASE_DIR) --memory-limit $(GATE_TOP_MEMORY_MB) \
  --report-seconds $(GATE_TOP_REPORT_SECONDS)

.PHONY: gate-top-case gate-top-sv gate-top-sv-rtl

gate-top-case:
	@python3 dv/top/write_gate_case.py --case $(GATE_TOP_CASE) --out $(GATE_TOP_CASE_DIR)

gate-top-sv: gate-top-case
	@nice $(gate_top_sv_command) --netlist $(GATE_TOP_NETLIST) --out $(GATE_BUILD)/top_sv/netlist \
	  -- rtl/pkg/tdm_pkg.sv $(MACRO_MODELS)

gate-top-sv-rtl: gate-top-case
	@nice $(gate_top_sv_command) --rtl --out $(GATE_BUILD)/top_sv/rtl -- -f rtl/tdm_sim.f

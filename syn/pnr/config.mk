# ORFS design configuration for make pnr. PNR_UNIT picks the unit, and every
# unit runs at the reduced size below with the same flow settings and SDC.
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= host_sched

# REDUCED SIZES
# Two hosts of 8 functions each, 2 classes and 32 queues, one network port, and
# 512 cells on each side in 8 banks. The ingress skid FIFO is cut to 4 beats,
# because at 16 beats of 1,155 bits its flops alone pass 40,000 cells.
PNR_CFG := '{hosts:2,ports:1,funcs_per_host:8,functions:16,classes:2,queues:32,rx_cells:512,rx_banks:8,tx_cells:512,tx_banks:8,tag_w:20,tag_frac:4,skid_beats:4,egress_frames:16,default_headroom:416,rep_entries:512}
# Queue manager of the same 32 queues with 1,024 cells and one output, which keeps
# it near 30,000 cells. Its PD
# banks then pass 4,096 bits and become macros, as at full size.
PNR_QM  := '{queues:32,classes:2,pds:1056,outputs:1,egress_frames:16}
# The same with the two outputs of the RX instance (one per host)
PNR_QM_RX := '{queues:32,classes:2,pds:1056,outputs:2,egress_frames:16}

# UNITS
# A unit is laid out from its own module, or from the layout wrapper
# hum_pnr_UNIT where the top ties some of its ports or passes it a configuration
# struct of which it reads a few fields. A unit that both directions share is
# given the view that its instance in the top takes. The RX and TX cell buffers
# are the same netlist at these sizes, because only the cell and bank counts
# shape it, and so are the host and port egress adapters, so each is laid out
# once.
PNR_WRAPPED := host_sched port_sched pfc_wdog read_engine_tx tokens fetch_sched admission csr
PNR_MODULE_flr         := hum_flr
PNR_MODULE_tx_acct     := hum_tx_acct
PNR_MODULE_read_engine := hum_read_engine
PNR_MODULE_acct        := hum_acct
PNR_MODULE_stats       := hum_stats
PNR_MODULE_tx_ingress  := hum_tx_ingress
PNR_MODULE_rx_ingress  := hum_rx_ingress
PNR_MODULE_cell_buffer := hum_cell_buffer
PNR_MODULE_egress      := hum_egress
PNR_MODULE_queue_mgr   := hum_queue_mgr
PNR_MODULE_queue_mgr_rx := hum_queue_mgr
PNR_PARAMS_cell_buffer  := CB hum_pkg::cb_cfg_rx($(PNR_CFG))
PNR_PARAMS_queue_mgr    := QM $(PNR_QM)
PNR_PARAMS_queue_mgr_rx := QM $(PNR_QM_RX)

ifneq ($(filter $(PNR_UNIT),$(PNR_WRAPPED)),)
  export DESIGN_NAME = hum_pnr_$(PNR_UNIT)
  PNR_WRAPPER        = $(PNR_ROOT)/syn/pnr/hum_pnr_$(PNR_UNIT).sv
else ifneq ($(PNR_MODULE_$(PNR_UNIT)),)
  export DESIGN_NAME = $(PNR_MODULE_$(PNR_UNIT))
  PNR_WRAPPER        =
else
  $(error PNR_UNIT $(PNR_UNIT) is not a unit of make pnr)
endif
export VERILOG_TOP_PARAMS = $(or $(PNR_PARAMS_$(PNR_UNIT)),CFG $(PNR_CFG))

# Early source latency of the neighbours' clock in ps, at most this unit's own
# insertion delay at the fast corner (the SDC and the check read it). The TX
# port scheduler's tree has reached its first flop after 124.7 to 129 ps there,
# and the host scheduler's after 131.9 to 135.7 ps, so both keep 10 ps below
# the least of those.
HUM_IO_EARLY_port_sched := 115
HUM_IO_EARLY_host_sched := 115
# The FLR unit's tree reached its first flop after 50.3 ps at the fast corner.
HUM_IO_EARLY_flr            := 40
# First figures of the other units, below any tree we expect of their sizes
HUM_IO_EARLY_read_engine_tx := 60
HUM_IO_EARLY_pfc_wdog       := 60
HUM_IO_EARLY_tokens         := 60
HUM_IO_EARLY_tx_acct        := 60
HUM_IO_EARLY_read_engine    := 80
HUM_IO_EARLY_acct           := 80
HUM_IO_EARLY_stats          := 60
HUM_IO_EARLY_tx_ingress     := 80
HUM_IO_EARLY_rx_ingress     := 80
HUM_IO_EARLY_fetch_sched    := 80
HUM_IO_EARLY_admission      := 60
HUM_IO_EARLY_cell_buffer    := 60
HUM_IO_EARLY_egress         := 80
HUM_IO_EARLY_csr            := 80
export HUM_IO_EARLY ?= $(or $(HUM_IO_EARLY_$(PNR_UNIT)),150)

export PLATFORM        = asap7
export DESIGN_NICKNAME = hum_$(PNR_UNIT)

# SOURCES
# The RAM wrappers map every array over 4,096 bits to the ASAP7 macros.
PNR_FILES = $(shell grep -hv '^\s*\(#\|//\|$$\)' $(PNR_ROOT)/rtl/hum.f $(PNR_ROOT)/syn/hum_macros.f)
export VERILOG_FILES      = $(addprefix $(PNR_ROOT)/,$(PNR_FILES)) $(PNR_WRAPPER)
export VERILOG_DEFINES    = -D HUM_RAM_MACROS
export SDC_FILE           = $(PNR_ROOT)/syn/pnr/hum.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

export ADDER_MAP_FILE =

# The beat FIFOs of the ingress and egress adapters are flops of 4 to 8 beats
# of 1,155 bits, past the flow's default limit of 4,096 bits for an inferred
# memory. The RAM wrappers still map every RAM over 4,096 bits to macros.
export SYNTH_MEMORY_MAX_BITS = 16384

# MACROS
PNR_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LEF_DIR  = $(FLOW_HOME)/platforms/asap7/lef
export ADDITIONAL_LEFS  = $(wildcard $(PNR_LEF_DIR)/fakeram7_*.lef $(PNR_LEF_DIR)/fakeregfile_*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# Synthesis and repair use the slow corner, and both corners are timed.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair may add as many buffers as hold needs (syn/pnr/repair.tcl).
export PRE_CTS_TCL          = $(PNR_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/repair.tcl

# Hold is repaired with a margin, because detailed routing took 40 ps of
# hold slack from the outputs at the fast corner after repair had met it.
export HOLD_SLACK_MARGIN = 60

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# Per-corner slack and worst paths for the check
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/corner_slack.tcl

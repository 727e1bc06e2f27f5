# ORFS design configuration for make pnr. PNR_UNIT picks the unit, and every
# unit runs at the reduced size below with the same flow settings and SDC.
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= host_sched

# REDUCED SIZES
# Two hosts of 8 functions each, 2 classes and 32 queues, one network port.
# The buffer figures are read by none of the units below.
PNR_CFG := '{hosts:2,ports:1,funcs_per_host:8,functions:16,classes:2,queues:32,rx_cells:512,rx_banks:8,tx_cells:512,tx_banks:8,tag_w:20,tag_frac:4,skid_beats:16,egress_frames:16,default_headroom:416,rep_entries:512}
# Queue manager of the same 32 queues with 1,024 cells and one output, which keeps
# it near 30,000 cells. Its PD
# banks then pass 4,096 bits and become macros, as at full size.
PNR_QM  := '{queues:32,classes:2,pds:1056,outputs:1,egress_frames:16}

ifeq ($(PNR_UNIT),host_sched)
  export DESIGN_NAME        = hum_pnr_host_sched
  export VERILOG_TOP_PARAMS = CFG $(PNR_CFG)
  PNR_WRAPPER               = $(PNR_ROOT)/syn/pnr/hum_pnr_host_sched.sv
else ifeq ($(PNR_UNIT),port_sched)
  export DESIGN_NAME        = hum_pnr_port_sched
  export VERILOG_TOP_PARAMS = CFG $(PNR_CFG)
  PNR_WRAPPER               = $(PNR_ROOT)/syn/pnr/hum_pnr_port_sched.sv
else ifeq ($(PNR_UNIT),queue_mgr)
  export DESIGN_NAME        = hum_queue_mgr
  export VERILOG_TOP_PARAMS = QM $(PNR_QM)
  PNR_WRAPPER               =
else
  $(error PNR_UNIT must be host_sched, port_sched or queue_mgr, not $(PNR_UNIT))
endif

# Early source latency of the neighbours' clock in ps, at most this unit's own
# insertion delay at the fast corner (the SDC and the check read it). The TX
# port scheduler's tree has reached its first flop after 124.7 to 129 ps there,
# and the host scheduler's after 131.9 to 135.7 ps, so both keep 10 ps below
# the least of those.
HUM_IO_EARLY_port_sched := 115
HUM_IO_EARLY_host_sched := 115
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

# Hold is repaired with a margin, because detailed routing took 40 ps of
# hold slack from the outputs at the fast corner after repair had met it.
export HOLD_SLACK_MARGIN = 60

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# Per-corner slack and worst paths for the check
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/corner_slack.tcl

# OpenROAD flow configuration, the whole block or one unit: make synth|pnr [UNIT=<module>]
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(shell sed 's|^|$(PROJECT)/|' $(PROJECT)/rtl/mly.f)
export VERILOG_DEFINES = -D SYNTHESIS -D MLY_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(PROJECT)/syn/constraint.sdc
export ADDER_MAP_FILE :=

# Units synthesized alone get the parameters that mly_top gives them
UNIT_PARAMS_mly_pstore = NUM_FREE 2 NUM_RD 2
UNIT_PARAMS_mly_host = NUM_SRC 8 NUM_INT_CMD 2
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))

# RAM macros used by the RAM wrappers
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/$(PLATFORM)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
# A unit may place its macros itself
export MACRO_PLACEMENT_TCL = $(wildcard $(PROJECT)/syn/$(UNIT)_macros.tcl)
export GDS_ALLOW_EMPTY = fake.*
# mly_host has 4,823 pins, which get two layers on each side of the die. Its core is given more
# room than its cells need, because about 3,300 input bits converge on its two merges.
UNIT_UTILIZATION_mly_host = 25
UNIT_PIN_LAYERS_H_mly_host = M4 M6
UNIT_PIN_LAYERS_V_mly_host = M5 M7
export IO_PLACER_H = $(or $(UNIT_PIN_LAYERS_H_$(UNIT)),M4)
export IO_PLACER_V = $(or $(UNIT_PIN_LAYERS_V_$(UNIT)),M5)
export CORE_UTILIZATION = $(or $(UNIT_UTILIZATION_$(UNIT)),40)
# mly_host's core has room to spare, so its cells may spread over it and leave room for the
# wires of its wide event ports
UNIT_DENSITY_mly_host = 0.35
export PLACE_DENSITY = $(or $(UNIT_DENSITY_$(UNIT)),0.6)
export SKIP_LAST_GASP = 1

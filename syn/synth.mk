# ASAP7 slow corner, regular threshold
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
PLATFORM_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

STD_CELL_LIBS := \
  $(PLATFORM_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(PLATFORM_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(PLATFORM_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(PLATFORM_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(PLATFORM_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# every macro that the RAM wrappers may pick, listed after the cells because the first library sets the units
MACRO_NAMES := \
  fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
MACRO_LIBS := $(foreach macro,$(MACRO_NAMES),$(PLATFORM_LIB_DIR)/$(macro).lib)

SYNTH_LIBS := $(STD_CELL_LIBS) $(MACRO_LIBS)
SYNTH_SDC := syn/constraints.sdc

# the platform's own exclusions; clock gates come only from the wrapper
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# macro selection and the clock gate cell in the RAM and gate wrappers
SYNTH_DEFINES := DGF_ASAP7

# parameters of each unit alone, as SYNTH_PARAMS_<unit> = NAME=VALUE ..; none differ from the defaults

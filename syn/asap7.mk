# ASAP7 libraries for synthesis and layout

PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
ASAP7_LEF_DIR := $(PLATFORM_DIR)/lef

# Standard cells at the slow corner, RVT only
SYNTH_CELL_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
DONT_USE_CELLS  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros that rtl/common/mrs_ram_1p.sv and mrs_ram_1r1w.sv instantiate
RAM_MACROS      := fakeram7_256x32 fakeram_256x64 fakeram_512x8 fakeregfile_128x64
RAM_MACRO_LIBS  := $(RAM_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
RAM_MACRO_LEFS  := $(RAM_MACROS:%=$(ASAP7_LEF_DIR)/%.lef)

TECH_LEF        := $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef
SC_LEF          := $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef
SYNTH_SDC       := syn/mrs_top.sdc

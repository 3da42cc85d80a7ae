# ASAP7 libraries at the slow corner

ifeq ($(strip $(FLOW_HOME)),)
  ASAP7_LIB_DIR = $(error FLOW_HOME is not set, so the ASAP7 platform cannot be found)
else
  ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
endif

# Standard cells, RVT, slow corner
ASAP7_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Memory macros, read after the cells so that the cells set the units
ASAP7_MACRO_LIBS = \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
  $(ASAP7_LIB_DIR)/fakeram7_64x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# Cells the platform keeps out of synthesis
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Area target: standard-cell area of the block at most this many times the TCAM's own
AREA_RATIO_LIMIT = 4

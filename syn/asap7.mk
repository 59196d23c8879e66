# ASAP7 libraries for synthesis at the slow corner

PLATFORM_DIR ?= /opt/orfs/flow/platforms/asap7
ASAP7_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
ASAP7_VT = RVT

# standard cells come first because the first library sets the time unit (ps),
# and the macro libraries are written in ns
SYNTH_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/fakeram7_64x256.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib

# =============================================================================
# asap7.mk
# Slow-corner libraries and settings for synthesis
# =============================================================================

SYN_PLATFORM  := $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR   := $(SYN_PLATFORM)/lib/NLDM

# Standard cells, RVT at the slow corner (SS)
SYN_CELL_LIBS := $(addprefix $(SYN_LIB_DIR)/, \
                   asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# The RAM macros have one corner only, in ns, so they are read last
SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/, \
                    fakeregfile_64x64.lib \
                    fakeregfile_32x46.lib)

SYN_TECH_LEF  := $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef

# The platform bars its weakest cells, scan flops and clock gates
SYN_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_SDC       := syn/lrb_top.sdc

# Units of the top kept whole in synthesis for layout, each proven alone.
# RoIB-R adds the request unit.
SYN_UNITS     := lrb_rst_sync lrb_csr lrb_link_rx lrb_page_buf lrb_assemble \
                 lrb_timeout lrb_record lrb_dispatch lrb_skid lrb_decide \
                 lrb_throttle
SYN_UNITS_R   := $(SYN_UNITS) lrb_robreq
SYN_THREADS   := 4
SYN_BUILDS    := d r

export SYN_CELL_LIBS SYN_MACRO_LIBS SYN_TECH_LEF SYN_DONT_USE SYN_SDC SYN_THREADS SYN_UNITS

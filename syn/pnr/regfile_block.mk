# =============================================================================
# regfile_block.mk
# Layout settings of the register-file pin-access block
# =============================================================================

# Six register files ringed by their flops, laid out with the settings of
# the reduced builds in about a minute (make pnr-block)
include $(LRB_ROOT)/syn/pnr/common.mk

export DESIGN_NAME = regfile_block

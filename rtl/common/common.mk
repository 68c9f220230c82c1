# Build settings of the shared cells, read by the top Makefile: each cell is linted alone as a
# top with its bound checker (name:top); the blocks lint them again inside their own tops.
common_LINT_TOPS := reset_sync:dsp_reset_sync skid_buf:dsp_skid_buf axil_slave:dsp_axil_slave

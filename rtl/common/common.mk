# Build settings of the shared cells, read by the top Makefile: each cell is linted alone as a
# top with its bound checker (name:top), at its default parameters (the FIR core's set); the
# blocks lint them again inside their own tops.
common_LINT_TOPS := reset_sync:dsp_reset_sync skid_buf:dsp_skid_buf axil_slave:dsp_axil_slave \
                    commit_check:dsp_commit_check final_add:dsp_final_add coeff_bank:dsp_coeff_bank

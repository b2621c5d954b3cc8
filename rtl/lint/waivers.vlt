`verilator_config

// the error mapping takes MAX_BITS like every other coding unit, but works on the full error width
lint_off -rule UNUSEDPARAM -file "*/fb_errmap.v" -match "*'MAX_BITS'*"

// the reset synchronizer stages are data flops that the asynchronous reset clears
lint_off -rule SYNCASYNCNET -file "*/fb_rst_sync.v" -match "*'*sync_q'*"

// apb write strobes and protection are ignored, because every register write is a full word
lint_off -rule UNUSEDSIGNAL -file "*/fb_top.v" -match "*'pstrb_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/fb_top.v" -match "*'pprot_i'*"

// the receive parser takes the decoder enable edge itself
lint_off -rule UNUSEDSIGNAL -file "*/fb_top.v" -match "*'dec_start'*"

// the context stage counts the words of a line itself
lint_off -rule UNUSEDSIGNAL -file "*/fb_ctx.v" -match "*'lb_word_last_i'*"

// the encoder configuration word also carries the fields of the other units
lint_off -rule UNUSEDSIGNAL -file "*/fb_ctx_seq.v" -match "*'cfg_now'*"

// the stripe width is a multiple of 8 pixels and at most 480, so only its word count is used
lint_off -rule UNUSEDSIGNAL -file "*/fb_ctx_seq.v" -match "*'stripe_width'*"

// with MAX_BITS 16 the scaled product is one bit wider than the error it is cut to
lint_off -rule UNUSEDSIGNAL -file "*/fb_run.v" -match "*'ri_err_wide'*"

// below MAX_BITS 15 the scaled error is narrower than the error bus
lint_off -rule UNUSEDSIGNAL -file "*/fb_nearmul.v" -match "*'err_i'*"

// shared units whose other outputs serve another instance or the other direction
lint_off -rule PINCONNECTEMPTY -file "*/fb_genc.v"
lint_off -rule PINCONNECTEMPTY -file "*/fb_enc_lane.v"
lint_off -rule PINCONNECTEMPTY -file "*/fb_dec_lane.v"

// reads are issued only with room counted in the output fifo, so its ready is not needed
lint_off -rule PINCONNECTEMPTY -file "*/fb_pack_read.v" -match "*'in_ready_o'*"

// at MAX_BITS 8 MAXVAL is all ones, so its copy holds no register and takes no clock
lint_off -rule UNUSEDSIGNAL -file "*/fb_maxval_copy.v" -match "*'clk_i'*"

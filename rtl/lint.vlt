`verilator_config
// Lint waivers, each with its reason

// Package constants serve both builds; a smaller build leaves some unread
lint_off -rule UNUSEDPARAM -file "*/ank_pkg.sv"

// The shared legality check reads only the fields it checks
lint_off -rule UNUSEDSIGNAL -file "*/ank_pkg.sv" -match "*'ctx'*"

// Bit 0 of a response only tells OKAY from EXOKAY; an error has bit 1 set
lint_off -rule UNUSEDSIGNAL -file "*/ank_job_axi.sv" -match "*i_axi_rresp*"
lint_off -rule UNUSEDSIGNAL -file "*/ank_job_axi.sv" -match "*i_axi_bresp*"

// A descriptor's status field is never read
lint_off -rule UNUSEDSIGNAL -file "*/ank_job_fetch.sv" -match "*i_r_data*"

// An LLR record's tone and symbol follow from its place in the buffer
lint_off -rule UNUSEDSIGNAL -file "*/ank_job_llrwr.sv" -match "*i_llr_tuser*"

// The core's context comes from commits in build S and from the DMA in build J,
// so one of the two sources is unread in each build
lint_off -rule UNUSEDSIGNAL -file "*/ank_core.sv" -match "*'i_ctx*"
lint_off -rule UNUSEDSIGNAL -file "*/ank_core.sv" -match "*'commit_*"

// Build S leaves the build J outputs of the core open
lint_off -rule UNUSEDSIGNAL -file "*/ank_mimo_s.sv" -match "*'ctx_level'*"
lint_off -rule UNUSEDSIGNAL -file "*/ank_mimo_s.sv" -match "*'soft_*"

// Only the H reader reports how far its bursts are granted
lint_off -rule PINCONNECTEMPTY -file "*/ank_job_yread.sv" -match "*o_granted_ptr*"
lint_off -rule PINCONNECTEMPTY -file "*/ank_job_pread.sv" -match "*o_granted_ptr*"
lint_off -rule PINCONNECTEMPTY -file "*/ank_job_lread.sv" -match "*o_granted_ptr*"

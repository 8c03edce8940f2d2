# Row 22 changes only the default arm of the state case. The state register
# stays unmatched so that the proof sees it hold named states only. job_ready
# decodes the same register and is kept inside every partition that reads it,
# because a free job_ready would select the default arm.
[match *]
gold-nomatch exp_state
gold-nomatch state_next

[partition *]
sticky job_ready

# Commit control order queue with TMPL_AW 2
# queue and fields are 1-induction proofs, progress is an abc pdr proof, and the cover tasks
# reach every exit of the tracked order and the progress bound within 20 and 12 cycles.
[tasks]
queue
fields
progress
queue_cover
progress_cover

[options]
queue: mode prove
queue: depth 1
fields: mode prove
fields: depth 1
progress: mode prove
queue_cover: mode cover
queue_cover: depth 20
progress_cover: mode cover
progress_cover: depth 12

[engines]
queue: smtbmc bitwuzla
fields: smtbmc yices
progress: abc pdr
queue_cover: smtbmc yices
progress_cover: smtbmc yices

[script]
queue: read_slang -D FORMAL -D FV_QUEUE -I rtl/include -G TMPL_AW=2 --top amb_commit_ctrl rtl/amb_commit_ctrl.v dv/formal/amb_commit_ctrl_fv.sv
fields: read_slang -D FORMAL -D FV_FIELDS -I rtl/include -G TMPL_AW=2 --top amb_commit_ctrl rtl/amb_commit_ctrl.v dv/formal/amb_commit_ctrl_fv.sv
progress: read_slang -D FORMAL -D FV_PROGRESS -I rtl/include -G TMPL_AW=2 --top amb_commit_ctrl rtl/amb_commit_ctrl.v dv/formal/amb_commit_ctrl_fv.sv
queue_cover: read_slang -D FORMAL -D FV_QUEUE -D FV_COVER -I rtl/include -G TMPL_AW=2 --top amb_commit_ctrl rtl/amb_commit_ctrl.v dv/formal/amb_commit_ctrl_fv.sv
progress_cover: read_slang -D FORMAL -D FV_PROGRESS -D FV_COVER -I rtl/include -G TMPL_AW=2 --top amb_commit_ctrl rtl/amb_commit_ctrl.v dv/formal/amb_commit_ctrl_fv.sv
prep -top amb_commit_ctrl

[files]
rtl/amb_commit_ctrl.v rtl/amb_commit_ctrl.v
rtl/include/amb_defs.vh rtl/include/amb_defs.vh
rtl/include/amb_regmap.vh rtl/include/amb_regmap.vh
dv/formal/amb_commit_ctrl_fv.sv dv/formal/amb_commit_ctrl_fv.sv

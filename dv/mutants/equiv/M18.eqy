# M18 against the unchanged commit control, whole module
[gold]
read_slang --top amb_commit_ctrl gold.v
prep -top amb_commit_ctrl

[gate]
read_slang --top amb_commit_ctrl gate.v
prep -top amb_commit_ctrl

[strategy sby]
use sby
depth 5
engine smtbmc yices

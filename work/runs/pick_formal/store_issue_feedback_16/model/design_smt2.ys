# running in /work/wt/pick/work/runs/pick_formal/store_issue_feedback_16/model/
read_rtlil design_prep.il
hierarchy -smtcheck
delete */t:$print
formalff -assume
dffunmap
stat
write_smt2 -wires design_smt2.smt2

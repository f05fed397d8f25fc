# Sequential miter of smo_jobq_gen against a changed copy, run by prove_gen_change.py
[tasks]
uplink
precoder

[options]
mode prove
timeout 1800

# Latch correspondence merges the registers the two copies hold alike, then PDR proves the rest
[engines]
abc lcorr; pdr

[script]
uplink: read_slang --top smo_jobq_gen_miter smo_pkg.sv smo_jobq_pkg.sv smo_jobq_gen.sv smo_jobq_gen_changed.sv smo_jobq_gen_miter.sv
precoder: read_slang --top smo_jobq_gen_miter -G PRECODER=1 smo_pkg.sv smo_jobq_pkg.sv smo_jobq_gen.sv smo_jobq_gen_changed.sv smo_jobq_gen_miter.sv
prep -top smo_jobq_gen_miter
setundef -init -zero

[files]
smo_pkg.sv
smo_jobq_pkg.sv
smo_jobq_gen.sv
smo_jobq_gen_changed.sv
smo_jobq_gen_miter.sv

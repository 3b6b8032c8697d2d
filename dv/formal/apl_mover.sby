[tasks]
prove host prove_mode
cover host cover_mode
unbounded host pdr_mode
acl_prove acl prove_mode
acl_cover acl cover_mode
acl_unbounded acl pdr_mode
cover_3 host_long cover_mode
unbounded_3 host_long pdr_mode
acl_cover_3 acl_long cover_mode
acl_unbounded_3 acl_long pdr_mode

[options]
prove_mode: mode bmc
host: depth 24
acl: depth 25
host_long: depth 30
acl_long: depth 30
cover_mode: mode cover
pdr_mode: mode prove

[engines]
prove_mode: abc bmc3
cover_mode: smtbmc yices
pdr_mode: abc pdr

[script]
host: read_slang -G MAX_MOVES=2 -G SLOTS=2 -G BUCKET_W=1 -G ENTRY_W=3 --top apl_mover_formal apl_pkg.sv apl_mover.sv apl_mover_formal.sv
acl: read_slang -G MAX_MOVES=2 -G SLOTS=2 -G BUCKET_W=1 -G ENTRY_W=3 -G RELOCATE=1 -G SLICED=1 --top apl_mover_formal apl_pkg.sv apl_mover.sv apl_mover_formal.sv
host_long: read_slang -G MAX_MOVES=3 -G SLOTS=2 -G BUCKET_W=1 -G ENTRY_W=2 --top apl_mover_formal apl_pkg.sv apl_mover.sv apl_mover_formal.sv
acl_long: read_slang -G MAX_MOVES=3 -G SLOTS=2 -G BUCKET_W=1 -G ENTRY_W=3 -G RELOCATE=1 -G SLICED=1 --top apl_mover_formal apl_pkg.sv apl_mover.sv apl_mover_formal.sv
prep -top apl_mover_formal

[files]
../../rtl/common/apl_pkg.sv
../../rtl/common/apl_mover.sv
apl_mover_formal.sv

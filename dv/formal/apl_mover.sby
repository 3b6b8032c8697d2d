[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -G MAX_MOVES=2 -G SLOTS=2 -G BUCKET_W=1 -G ENTRY_W=3 --top apl_mover_formal apl_pkg.sv apl_mover.sv apl_mover_formal.sv
prep -top apl_mover_formal

[files]
../../rtl/common/apl_pkg.sv
../../rtl/common/apl_mover.sv
apl_mover_formal.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DAPL_BUILD_SMALL --top apl_ecmp_formal apl_pkg.sv apl_ecmp_pkg.sv apl_prio_enc.sv apl_ecmp_map.sv apl_ecmp_formal.sv
prep -top apl_ecmp_formal

[files]
../../rtl/common/apl_pkg.sv
../../rtl/ecmp/apl_ecmp_pkg.sv
../../rtl/common/apl_prio_enc.sv
../../rtl/ecmp/apl_ecmp_map.sv
apl_ecmp_formal.sv

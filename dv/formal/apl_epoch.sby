[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top apl_epoch_formal apl_pkg.sv apl_epoch_if.sv apl_fifo.sv apl_epoch_unit.sv apl_epoch_formal.sv
prep -top apl_epoch_formal

[files]
../../rtl/common/apl_pkg.sv
../../rtl/common/apl_epoch_if.sv
../../rtl/common/apl_fifo.sv
../../rtl/update/apl_epoch_unit.sv
apl_epoch_formal.sv

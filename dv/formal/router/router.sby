[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ntw_bank_router_formal ntw_pkg.sv ntw_bank_queue.sv ntw_bank_router.sv ntw_bank_router_formal_sva.sv ntw_bank_router_formal.sv
prep -top ntw_bank_router_formal
memory_map
opt -full
async2sync

[files]
../../../rtl/ntw_pkg.sv
../../../rtl/core/ntw_bank_queue.sv
../../../rtl/core/ntw_bank_router.sv
../../../rtl/assert/ntw_bank_router_formal_sva.sv
ntw_bank_router_formal.sv

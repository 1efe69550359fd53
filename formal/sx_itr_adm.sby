[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I. sx_itr_adm.v sx_itr_adm_fv.sv --top sx_itr_adm_fv
prep -top sx_itr_adm_fv

[files]
../rtl/sx_itr_adm.v
../rtl/include/sx_geom.vh
../rtl/include/sx_params.vh
sx_itr_adm_fv.sv

[tasks]
bmc
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include -I rtl/common \
  rtl/common/hw_fifo.v \
  rtl/common/hw_arb_rr.v \
  rtl/admit/hw_l2_admit_encode.v \
  rtl/admit/hw_l2_admit_table.v \
  rtl/admit/hw_l2_admit_group.v \
  rtl/admit/hw_l2_admit_quota.v \
  rtl/admit/hw_l2_admit_pick.v \
  rtl/admit/hw_l2_admit.v \
  rtl/common/hw_ram_1p.v \
  rtl/common/hw_ram_1r1w.v \
  rtl/common/hw_secded_enc.v \
  rtl/common/hw_secded_dec.v \
  rtl/common/hw_l2_addr_build.v \
  rtl/bank/hw_l2_bank_ecc_dec.v \
  rtl/bank/hw_l2_bank_ecc_enc.v \
  rtl/bank/hw_l2_bank_victim.v \
  rtl/bank/hw_l2_bank_walk.v \
  rtl/bank/hw_l2_bank_decide.v \
  rtl/bank/hw_l2_bank_input.v \
  rtl/bank/hw_l2_bank_resp.v \
  rtl/bank/hw_l2_bank_front.v \
  rtl/bank/hw_l2_bank_back.v \
  rtl/bank/hw_l2_bank.v \
  rtl/miss/hw_l2_miss_ram.v \
  rtl/miss/hw_l2_miss_lbuf.v \
  rtl/miss/hw_l2_miss_target.v \
  rtl/miss/hw_l2_miss_wbb_port.v \
  rtl/miss/hw_l2_miss_wbb_drain.v \
  rtl/miss/hw_l2_miss_wbb.v \
  rtl/miss/hw_l2_miss_mshr.v \
  rtl/miss/hw_l2_miss.v \
  fv_min_entry.sv --top fv_min_entry
prep -top fv_min_entry
# The write-back buffer's encode function is static and is called from both a
# clocked and a combinational block, which gives its input a second driver
# from a flop that nothing reads. That flop is deleted.
delete t:$dff w:u_miss.u_wbb.encode.onehot %ci1 %i
check -assert
memory_map
opt -fast

[files]
rtl
dv/formal/fv_min_entry.sv

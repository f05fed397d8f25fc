# Read fences of smo_idft for one TP UE of N = 6 with one data symbol: a bounded proof from reset on a model
# whose array steps and fixed waits take any number of cycles, and a cover run that reaches pass-2 reads
[tasks]
fences_bmc
fences_cover

[options]
fences_bmc: mode bmc
fences_bmc: depth 40
fences_cover: mode cover
fences_cover: depth 40
timeout 1200

[engines]
fences_bmc: abc bmc3
fences_cover: smtbmc yices

[script]
exec -expect-return 0 -- python3 resize_pkg.py smo_pkg.sv small/smo_pkg.sv SMO_AXI_ADDR_W=14 SMO_TP_ACK_W=6
exec -expect-return 0 -- python3 one_size.py 5 smo_tp_sizes_pkg.sv small/smo_tp_sizes_pkg.sv
exec -expect-return 0 -- python3 one_size.py 5 smo_idft_plans_pkg.sv small/smo_idft_plans_pkg.sv
read_slang --top smo_idft_formal small/smo_pkg.sv smo_cmac_pkg.sv small/smo_tp_sizes_pkg.sv smo_idft_tw_pkg.sv small/smo_idft_plans_pkg.sv smo_idft_pkg.sv smo_idft_formal.sv smo_idft.sv smo_skid.sv smo_idft_rd.sv smo_idft_tw.sv smo_idft_phase.sv
hierarchy -top smo_idft_formal
proc -norom
prep -top smo_idft_formal
# The step engine (contexts, pair slots, tile engine, twiddle walk, result counts, sample collection) and the
# counters of the weight loads, turns and the end of a pass-1 step are cut to free values, so a step or a fixed
# wait may end in any cycle and pass 2 comes within the depth. The drain's column count keeps its top bit, which
# ends the tile reads of a word, and only the column below it is cut. With a free top bit the reads of a word
# could end twice and drain a word that does not exist. The count stops the job when a name is no longer in the
# unit.
splitnets -format _ w:u_dut.drain_col_q
# The split bits lose the name of the whole count, because with it the trace of a failed proof could not be
# written
setattr -unset hdlname w:u_dut.drain_col_q_*
select -set cut w:u_dut.ctx_q w:u_dut.act_q w:u_dut.issue_on_q w:u_dut.issue_done_q w:u_dut.list_q w:u_dut.walk_left_q w:u_dut.entry_q w:u_dut.exact_q w:u_dut.kind_q w:u_dut.step_q w:u_dut.pre_q w:u_dut.outstanding_q w:u_dut.op_q
select -set cut @cut w:u_dut.pslot_q w:u_dut.pslot_two_q w:u_dut.eng_on_q w:u_dut.eng_slot_q w:u_dut.eng_half_q w:u_dut.eng_load_q w:u_dut.eng_store_q w:u_dut.eng_load_vec_q w:u_dut.eng_load_two_q w:u_dut.eng_store_two_q w:u_dut.next_vec_q w:u_dut.done_vec_q
select -set cut @cut w:u_dut.emit_on_q w:u_dut.ctx_group_q w:u_dut.coll_vec_q w:u_dut.coll_done_q w:u_dut.wload_q w:u_dut.col_q
select -set cut @cut w:u_dut.drain_col_q_0 w:u_dut.drain_col_q_1 w:u_dut.drain_col_q_2 w:u_dut.drain_col_q_3
# The drain's tile words are cut as well. They reach only the data of the intermediate beats, which no property
# reads, and the beat's register slice would otherwise keep both drain banks in the model.
select -set cut @cut w:u_dut.turn_drain_rd
select -assert-count 36 @cut
cutpoint @cut
opt_clean

[files]
dv/formal/resize_pkg.py
dv/formal/idft/one_size.py
rtl/smo_pkg.sv
rtl/smo_cmac_pkg.sv
rtl/smo_tp_sizes_pkg.sv
rtl/smo_idft_tw_pkg.sv
rtl/smo_idft_plans_pkg.sv
rtl/smo_idft_pkg.sv
dv/formal/idft/smo_idft_formal.sv
rtl/smo_idft.sv
rtl/smo_skid.sv
rtl/smo_idft_rd.sv
rtl/smo_idft_tw.sv
rtl/smo_idft_phase.sv

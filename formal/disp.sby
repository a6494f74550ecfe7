[tasks]
ownership
order
progress

[options]
mode bmc
ownership: depth 5
order: depth 10
progress: depth 12

[engines]
smtbmc yices

[script]
ownership: read_slang -DCHECK_OWNERSHIP --top ij2_disp_prop -I include ij2_vote_word.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_ram_sp.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x34.v fakeram7_256x32.v fakeram7_128x64.v fakeram7_64x28.v fakeram7_64x25.v fakeram7_64x21.v ij2_disp_rob.v ij2_disp_timer.v ij2_disp_fence.v ij2_disp_events.v ij2_disp_outcome.v ij2_disp_queue.v ij2_disp_slots.v ij2_disp.v ij2_fv_queue.sv ij2_disp_prop.sv
order: read_slang -DCHECK_ORDER --top ij2_disp_prop -I include ij2_vote_word.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_ram_sp.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x34.v fakeram7_256x32.v fakeram7_128x64.v fakeram7_64x28.v fakeram7_64x25.v fakeram7_64x21.v ij2_disp_rob.v ij2_disp_timer.v ij2_disp_fence.v ij2_disp_events.v ij2_disp_outcome.v ij2_disp_queue.v ij2_disp_slots.v ij2_disp.v ij2_fv_queue.sv ij2_disp_prop.sv
progress: read_slang -DCHECK_PROGRESS --top ij2_disp_prop -I include ij2_vote_word.v ij2_vote_bit.v ij2_secded_enc.v ij2_secded_dec.v ij2_ram_sp.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x34.v fakeram7_256x32.v fakeram7_128x64.v fakeram7_64x28.v fakeram7_64x25.v fakeram7_64x21.v ij2_disp_rob.v ij2_disp_timer.v ij2_disp_fence.v ij2_disp_events.v ij2_disp_outcome.v ij2_disp_queue.v ij2_disp_slots.v ij2_disp.v ij2_fv_queue.sv ij2_disp_prop.sv
prep -top ij2_disp_prop
cutpoint ij2_disp_prop/w:u_dut.u_slots.expired_q
select -assert-count 16 t:$anyseq

[files]
rtl/include
rtl/ij2_vote_word.v
rtl/ij2_vote_bit.v
rtl/ij2_secded_enc.v
rtl/ij2_secded_dec.v
rtl/ij2_ram_sp.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x21.v
rtl/ij2_disp_rob.v
rtl/ij2_disp_timer.v
rtl/ij2_disp_fence.v
rtl/ij2_disp_events.v
rtl/ij2_disp_outcome.v
rtl/ij2_disp_queue.v
rtl/ij2_disp_slots.v
rtl/ij2_disp.v
formal/ij2_fv_queue.sv
formal/ij2_disp_prop.sv

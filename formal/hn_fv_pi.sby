[tasks]
glue_prove glue
glue_cover glue
lane_tb_prove lane_tb
lane_fb_prove lane_fb
lane_tb_cover lane_tb
lane_fb_cover lane_fb
lane_tb_progress lane_tb
lane_fb_progress lane_fb

[options]
glue_prove: mode prove
glue_prove: depth 2
glue_cover: mode cover
glue_cover: depth 16
lane_tb_prove: mode prove
lane_tb_prove: depth 2
lane_fb_prove: mode prove
lane_fb_prove: depth 2
lane_tb_cover: mode cover
lane_tb_cover: depth 32
lane_fb_cover: mode cover
lane_fb_cover: depth 32
lane_tb_progress: mode bmc
lane_tb_progress: depth 40
lane_fb_progress: mode bmc
lane_fb_progress: depth 40
multiclock off

[engines]
glue_prove: smtbmc bitwuzla
glue_cover: smtbmc boolector
lane_tb_prove: smtbmc bitwuzla
lane_fb_prove: smtbmc bitwuzla
lane_tb_cover: smtbmc boolector
lane_fb_cover: smtbmc boolector
lane_tb_progress: abc bmc3
lane_fb_progress: abc bmc3

[script]
glue: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DHN_FV_PI_LANE_MODEL -DFORMAL --top hn_fv_pi hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_fv_pi_lane_model.sv hn_pi.sv hn_fv_pi_pkg.sv hn_fv_pi.sv
lane_tb_prove: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DFORMAL --top hn_fv_pi_lane hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_pi_seq.sv hn_pi_pass.sv hn_pi_lane.sv hn_fv_pi_lane.sv
lane_tb_cover: read_slang -DHN_FV_PI_COVER -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DFORMAL --top hn_fv_pi_lane hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_pi_seq.sv hn_pi_pass.sv hn_pi_lane.sv hn_fv_pi_lane.sv
lane_tb_progress: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DHN_FV_FAIR -DFORMAL --top hn_fv_pi_lane hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_pi_seq.sv hn_pi_pass.sv hn_pi_lane.sv hn_fv_pi_lane.sv
lane_fb_prove: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DHN_FV_PI_INSERT=0 -DFORMAL --top hn_fv_pi_lane hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_pi_seq.sv hn_pi_pass.sv hn_pi_lane.sv hn_fv_pi_lane.sv
lane_fb_cover: read_slang -DHN_FV_PI_COVER -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DHN_FV_PI_INSERT=0 -DFORMAL --top hn_fv_pi_lane hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_pi_seq.sv hn_pi_pass.sv hn_pi_lane.sv hn_fv_pi_lane.sv
lane_fb_progress: read_slang -DHN_ENTERPRISE -DHN_NUM_IOQ=3 -DHN_NUM_TAGS=8 -DHN_PI_SLOTS=2 -DHN_PI_HANDLE_W=1 -DHN_FV_PI_INSERT=0 -DHN_FV_FAIR -DFORMAL --top hn_fv_pi_lane hn_pkg.sv hn_rr_pick.sv hn_fifo.sv hn_ram_1r1w.sv hn_pi_pkg.sv hn_pi_crc_line.sv hn_pi_seq.sv hn_pi_pass.sv hn_pi_lane.sv hn_fv_pi_lane.sv
glue: cutpoint hn_fv_pi/w:u_pi.u_tb_lane.take_free hn_fv_pi/w:u_pi.u_tb_lane.start_free hn_fv_pi/w:u_pi.u_tb_lane.res_free hn_fv_pi/w:u_pi.u_tb_lane.idle_free hn_fv_pi/w:u_pi.u_tb_lane.code_free hn_fv_pi/w:u_pi.u_fb_lane.take_free hn_fv_pi/w:u_pi.u_fb_lane.start_free hn_fv_pi/w:u_pi.u_fb_lane.res_free hn_fv_pi/w:u_pi.u_fb_lane.idle_free hn_fv_pi/w:u_pi.u_fb_lane.code_free
lane_tb: cutpoint hn_fv_pi_lane/w:u_lane.u_pass.close_state hn_fv_pi_lane/w:u_lane.u_pass.open_state hn_fv_pi_lane/w:u_lane.u_pass.c_code hn_fv_pi_lane/w:u_lane.u_pass.o_code hn_fv_pi_lane/w:u_lane.line_head hn_fv_pi_lane/w:u_lane.u_pass.write_data
lane_fb: cutpoint hn_fv_pi_lane/w:u_lane.u_pass.close_state hn_fv_pi_lane/w:u_lane.u_pass.open_state hn_fv_pi_lane/w:u_lane.u_pass.c_code hn_fv_pi_lane/w:u_lane.u_pass.o_code hn_fv_pi_lane/w:u_lane.line_head
prep
memory_map
techmap */t:$shiftx
opt -fast
setundef -anyseq
glue_cover: chformal -assert -remove
lane_tb_cover: chformal -assert -remove
lane_fb_cover: chformal -assert -remove
opt_clean

[files]
../rtl/hn_pkg.sv
../rtl/common/hn_assert.svh
../rtl/common/hn_ram_view.svh
../rtl/common/hn_rr_pick.sv
../rtl/common/hn_fifo.sv
../rtl/common/hn_ram_1r1w.sv
../rtl/pi/hn_pi_pkg.sv
../rtl/pi/hn_pi_crc_line.sv
../rtl/pi/hn_pi_seq.sv
../rtl/pi/hn_pi_pass.sv
../rtl/pi/hn_pi_lane.sv
../rtl/pi/hn_pi.sv
hn_fv_assert.svh
hn_fv_pi_pkg.sv
hn_fv_pi_lane_model.sv
hn_fv_pi_lane.sv
hn_fv_pi.sv

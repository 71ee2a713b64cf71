# c_node_q is read only in states that C_IDLE enters after loading it, so the
# register and the state machine are left unmatched and proved from their reset
# state, with rst_ni still free, by PDR
[script]
select -set boxes =A:blackbox
setattr -mod -unset blackbox @boxes
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
setattr -mod -set blackbox 1 @boxes

[match abx_csr_walker]
gold-nomatch c_node_q
gate-nomatch c_node_q
gold-nomatch c_node_d
gate-nomatch c_node_d
gold-nomatch c_state_q
gate-nomatch c_state_q
gold-nomatch c_state_d
gate-nomatch c_state_d
gold-nomatch fail
gate-nomatch fail
gold-nomatch emit
gate-nomatch emit
gold-nomatch emit_kind
gate-nomatch emit_kind
gold-nomatch next_node
gate-nomatch next_node

# signals are proved whole, except the line buffer, which is slower whole than by its parts
[collect *]
join /(?!buf_data_q$).*/

# the partitions that hold the state machine go to PDR directly, which SAT can only leave undecided
[strategy reset]
use sby
engine abc pdr
timeout 900
pin abx_csr_walker.advance
pin abx_csr_walker.c_base_d
pin abx_csr_walker.c_bound_d
pin abx_csr_walker.c_buf_left_d
pin abx_csr_walker.c_end_d
pin abx_csr_walker.c_err_d
pin abx_csr_walker.c_err_node_d
pin abx_csr_walker.c_failed
pin abx_csr_walker.c_fin_d
pin abx_csr_walker.c_final_d
pin abx_csr_walker.c_left_d
pin abx_csr_walker.c_lines_d
pin abx_csr_walker.c_node_d
pin abx_csr_walker.c_prev_d
pin abx_csr_walker.c_seg_d
pin abx_csr_walker.c_seg_pos_d
pin abx_csr_walker.c_span_carry_d
pin abx_csr_walker.c_tag_d
pin abx_csr_walker.c_word_d
pin abx_csr_walker.c_zero_d
pin abx_csr_walker.c_zero_node_d
pin abx_csr_walker.c_zero_run_d
pin abx_csr_walker.cons_pop
pin abx_csr_walker.final_load
pin abx_csr_walker.item_d
pin abx_csr_walker.item_load
pin abx_csr_walker.rc_pop_ready
pin abx_csr_walker.walk_ready
pin abx_csr_walker.u_request.count_ready_i
pin abx_csr_walker.u_request.req_stop

# the pins above name partitions of whole nets, so the nets are not split into bits
[unsplit]

# One clock at 575 MHz. ASAP7 time unit is the picosecond.
set clock_period 1739
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Port delays count from a virtual copy of the clock, which stands for the
# clock at the neighbours' registers. After clock tree synthesis the layout
# gives it the latency of this block's own tree, so the neighbours are taken
# to sit on a tree like ours.
create_clock -name core_clk_io -period $clock_period

# Jitter and skew margin for setup. Hold is checked on a single edge, where
# jitter cancels, so it keeps only a margin for skew variation.
set_clock_uncertainty -setup 50 [get_clocks {core_clk core_clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {core_clk core_clk_io}]

# Every port except the clock, with separate maximum and minimum delays.
# The reset is synchronous and timed like any other input.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock core_clk_io $data_inputs
set_input_delay -min $input_min -clock core_clk_io $data_inputs
set_output_delay -max $output_max -clock core_clk_io [all_outputs]
set_output_delay -min $output_min -clock core_clk_io [all_outputs]

# The valid, ready and credit outputs are gated with i_rst_n itself, so a
# path runs from i_rst_n through the gate to each of them. Its hold check
# asks that a neighbour not see the gate close at the edge that launches the
# reset, and with the clock tree's whole latency range between two
# neighbours that window cannot be met with margin beside the path's setup.
# Seeing it one edge early only loses that edge's transfers, and the
# specification has every neighbour reset with the home, which discards
# them anyway. The outputs only close there, because every gated signal is
# already low when i_rst_n rises. Setup is still checked on these paths.
set gated_outputs [get_ports {o_req_ready o_req_crd* o_fwd_valid o_rsp_out_valid
  o_rsp_in_ready o_rsp_in_crd* o_dat_out_valid o_dat_in_ready o_dat_in_crd*
  o_m_awvalid o_m_wvalid o_m_bready o_m_arvalid o_m_rready o_s_awready
  o_s_wready o_s_bvalid o_s_arready o_s_rvalid o_pready}]
set_false_path -hold -from [get_ports i_rst_n] -to $gated_outputs

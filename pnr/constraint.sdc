create_clock -name clk -period 15.625 [get_ports clk_i]

# PORT DELAYS
# A block output must be valid 7.0 ns after the clock edge, and a block input may arrive 7.5 ns
# after it, which leaves 0.5 ns for the wire between two blocks. The reset input is timed like
# the others because it leaves the top level's synchronizer on the clock.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 7.5 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 8.625 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# PATHS THROUGH A BLOCK
# An output that starts a path through another block must be valid at 5.0 ns, so it arrives at
# 5.5 ns. The block it passes through is given 2.5 ns, so its output is valid at 8.0 ns. The
# lh_fft glue holds a single gate on each of its paths and is given 1.0 ns.
#
# The store's grant is combinational from the filter and classifier requests and feeds the fetch
# state of lh_of and lh_class in the same cycle. That cycle is split into 6.5 ns for the client to
# present its request and address, 0.5 ns of wire, 4.0 ns from request to grant in the store,
# 0.5 ns of wire and 4.125 ns from the grant to the fetch state. In lh_of the client is
# lh_of_fetch.
#
# The glue blocks are named after their unit, and their ports after the submodule port they
# reach. lh_ring, lh_fft and lh_of register the scheduler's flush on entry, so it starts a path
# only where the flop in a glue block drives a submodule that passes it on.
switch [current_design] {
  lh_cstore {
    set_input_delay -clock clk -max 7.0 [get_ports {rd_req_i rd_addr_i[*] cls_req_i cls_addr_i[*]}]
    set_output_delay -clock clk -max 4.625 [get_ports {rd_gnt_o cls_gnt_o}]
    set_output_delay -clock clk -max 10.625 [get_ports wr_ready_o]
  }
  lh_class {
    set_output_delay -clock clk -max 9.125 [get_ports {cs_req_o cs_addr_o[*]}]
    set_input_delay -clock clk -max 11.5 [get_ports cs_gnt_i]
    set_input_delay -clock clk -max 5.5 [get_ports rec_ready_i]
    set_output_delay -clock clk -max 7.625 [get_ports rec_ready_o]
  }
  lh_ring {
    set_input_delay -clock clk -max 10.0 [get_ports win_ready_i]
  }
  lh_out {
    set_output_delay -clock clk -max 10.625 [get_ports rec_ready_o]
    set_input_delay -clock clk -max 5.5 [get_ports cs_wr_ready_i]
    set_output_delay -clock clk -max 7.625 [get_ports {pready_o pslverr_o}]
  }
  lh_sched {
    set_input_delay -clock clk -max 8.5 [get_ports {rec_ready_i res_valid_i}]
  }

  lh_fft_input {
    set_input_delay -clock clk -max 5.5 [get_ports {inv_started_i inv_full_i}]
    set_input_delay -clock clk -max 8.5 [get_ports written_i]
    set_input_delay -clock clk -max 9.0 [get_ports win_valid_i]
    set_output_delay -clock clk -max 7.625 [get_ports {win_ready_o inv_read_o}]
  }
  lh_fft_pair {
    # Only the last pair drives the split.
    if {[info exists ::env(FLOW_VARIANT)] && $::env(FLOW_VARIANT) eq "s5"} {
      set_output_delay -clock clk -max 10.625 [get_ports {out_tag_o[*]}]
    }
  }
  lh_fft_split {
    set_input_delay -clock clk -max 5.5 [get_ports {wr_tag_i[*]}]
    set_input_delay -clock clk -max 12.0 [get_ports xbin_ready_i]
    set_output_delay -clock clk -max 7.625 [get_ports written_o]
  }
  lh_fft_isplit {
    set_input_delay -clock clk -max 8.5 [get_ports read_i]
    set_input_delay -clock clk -max 9.0 [get_ports ybin_valid_i]
    set_output_delay -clock clk -max 10.625 [get_ports {started_o full_o}]
  }
  lh_fft_energy {
    set_input_delay -clock clk -max 10.0 [get_ports win_valid_i]
    set_input_delay -clock clk -max 12.0 [get_ports xbin_valid_i]
    set_input_delay -clock clk -max 9.0 [get_ports ybin_valid_i]
  }
  lh_fft {
    set_input_delay -clock clk -max 8.5 [get_ports u_input__win_ready_o]
    set_input_delay -clock clk -max 10.5 [get_ports xbin_ready_i]
    set_output_delay -clock clk -max 7.125 [get_ports {u_input__win_valid_i xbin_valid_o}]
    set_output_delay -clock clk -max 7.125 [get_ports {u_isplit__ybin_valid_i ybin_ready_o}]
    set_output_delay -clock clk -max 7.125 [get_ports {u_energy__ybin_valid_i chk_valid_o}]
    set_output_delay -clock clk -max 6.125 [get_ports {win_ready_o u_energy__win_valid_i}]
    set_output_delay -clock clk -max 4.125 [get_ports {u_split__xbin_ready_i u_energy__xbin_valid_i}]
  }

  lh_of_fetch {
    set_input_delay -clock clk -max 5.5 [get_ports flush_i]
    set_output_delay -clock clk -max 9.125 [get_ports {cs_req_o cs_addr_o[*]}]
    set_input_delay -clock clk -max 11.5 [get_ports {cs_gnt_i coef_ready_i}]
  }
  lh_of_product {
    set_input_delay -clock clk -max 5.5 [get_ports flush_i]
    set_input_delay -clock clk -max 9.0 [get_ports {xbin_valid_i ybin_ready_i}]
    set_output_delay -clock clk -max 4.625 [get_ports coef_ready_o]
    set_output_delay -clock clk -max 5.625 [get_ports xbin_ready_o]
  }
  lh_of_refine {
    set_input_delay -clock clk -max 5.5 [get_ports flush_i]
    set_output_delay -clock clk -max 10.625 [get_ports rd_buf_o]
    set_input_delay -clock clk -max 8.5 [get_ports {rd_data_i[*] refined_ready_i}]
  }
  lh_of_check {
    set_input_delay -clock clk -max 5.5 [get_ports flush_i]
    set_input_delay -clock clk -max 9.0 [get_ports fchk_valid_i]
    set_output_delay -clock clk -max 7.625 [get_ports {refined_ready_o res_valid_o}]
  }
  lh_of {
    if {[info exists ::env(LH_GLUE_PARTS)]} {
      set_output_delay -clock clk -max 10.625 [get_ports u_check__flush_i]
      set_input_delay -clock clk -max 5.5 [get_ports u_refine__rd_buf_o]
      set_output_delay -clock clk -max 7.625 [get_ports {u_refine__rd_data_i[*]}]
    } else {
      set_output_delay -clock clk -max 9.125 [get_ports {cs_req_o cs_addr_o[*]}]
      set_input_delay -clock clk -max 11.5 [get_ports cs_gnt_i]
      set_input_delay -clock clk -max 9.0 [get_ports {xbin_valid_i ybin_ready_i fchk_valid_i}]
      set_output_delay -clock clk -max 5.625 [get_ports xbin_ready_o]
      set_output_delay -clock clk -max 7.625 [get_ports res_valid_o]
    }
  }
}

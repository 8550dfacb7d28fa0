package agr_tb_pkg;
  timeunit 1ns; timeprecision 1ps;
  import agr_pkg::*;

  `include "agr_model_dpi.svh"

  // rising edges since time zero, the cycle between edges n and n+1 is cycle n
  longint unsigned current_cycle;

  // every check of the testbench reports through here, so a test can tell whether it passed
  int unsigned failures;

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic void fail_at_cycle(string message);
    fail($sformatf("[%0d] %s", current_cycle, message));
  endfunction

  `include "agr_tb_random.svh"
  `include "agr_tb_link.svh"
  `include "agr_tb_event.svh"
  `include "agr_tb_flit_listener.svh"
  `include "agr_tb_clock.svh"
  `include "agr_tb_reset.svh"
  `include "agr_tb_apb_manager.svh"
  `include "agr_tb_packet.svh"
  `include "agr_tb_axis_source.svh"
  `include "agr_tb_axis_sink.svh"
  `include "agr_tb_axi_memory.svh"
  `include "agr_tb_phy_channel.svh"
  `include "agr_tb_phy_tie.svh"
  `include "agr_tb_phy_monitor.svh"
  `include "agr_tb_watchdog.svh"
  `include "agr_tb_scoreboard.svh"
  `include "agr_tb_cut_tracker.svh"
  `include "agr_tb_load_counter.svh"
  `include "agr_tb_table_programmer.svh"
  `include "agr_tb_host.svh"
  `include "agr_tb_node_env.svh"
  `include "agr_tb_ctrl_reference.svh"

endpackage

module agr_csr_table
  import agr_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // table or map group selected in the access phase, and its word
    input  logic                                    select_i,
    input  logic                                    map_select_i,
    input  logic                                    compute_select_i,
    input  logic                [              2:0] word_i,
    input  logic                                    write_i,
    // verilator lint_off UNUSEDSIGNAL
    // no field of the group lies in bits 31:26
    input  logic                [ ApbDataWidth-1:0] wdata_i,
    // verilator lint_on UNUSEDSIGNAL
    // a read without error in its access phase, and a write that completes
    input  logic                                    read_i,
    input  logic                                    access_i,
    input  logic                                    write_done_i,
    output logic                                    error_o,
    output logic                                    wait_o,
    output logic                [ ApbDataWidth-1:0] rdata_o,
    output agr_table_write_t                        table_write_o,
    output logic                                    table_begin_o,
    output agr_epoch_t                              table_begin_epoch_o,
    output logic                                    table_dirs_valid_o,
    output logic                [NumTorusPorts-1:0] table_dirs_o,
    output logic                                    table_finish_o,
    output logic                                    table_commit_o,
    output agr_epoch_t                              table_commit_epoch_o,
    input  logic                                    table_commit_done_i,
    input  logic                                    table_commit_refused_i,
    input  logic                                    table_begin_refused_i,
    output logic                                    table_readback_o,
    output logic                [    NodeWidth-2:0] table_readback_pair_o,
    input  logic                                    table_readback_valid_i,
    input  agr_table_entry_t    [              1:0] table_readback_i,
    // verilator lint_off UNUSEDSIGNAL
    // the swap pulse is for the input units only
    input  agr_table_state_t                        table_state_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    window_open_i,
    output logic                                    compute_start_o,
    output agr_epoch_t                              compute_start_epoch_o,
    input  agr_compute_status_t                     compute_status_i,
    input  logic                                    map_busy_i,
    output logic                                    map_valid_o,
    output logic                                    map_write_o,
    output agr_node_t                               map_row_o,
    output logic                [    PortWidth-1:0] map_port_o,
    output agr_map_field_t                          map_field_o,
    input  logic                                    map_done_i,
    input  agr_map_field_t                          map_field_i
);

  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned PairWidth = NodeWidth - 1;

  typedef logic [DataWidth-1:0] data_t;

  // words of the group, from the register map
  localparam logic [2:0] WordCtrl = RegTableCtrl[4:2];
  localparam logic [2:0] WordDirs = RegTableDirs[4:2];
  localparam logic [2:0] WordAddr = RegTableAddr[4:2];
  localparam logic [2:0] WordData = RegTableData[4:2];
  localparam logic [2:0] WordCommit = RegCommit[4:2];
  localparam logic [2:0] WordStatus = RegTableStatus[4:2];
  localparam logic [2:0] WordEpoch = RegTableEpoch[4:2];
  localparam logic [2:0] WordMapAddr = RegMapAddr[4:2];
  localparam logic [2:0] WordMapData = RegMapData[4:2];
  localparam logic [2:0] WordMapStatus = RegMapStatus[4:2];
  localparam logic [2:0] WordSource = RegTableSource[4:2];
  localparam logic [2:0] WordStart = RegComputeStart[4:2];
  localparam logic [2:0] WordComputeStatus = RegComputeStatus[4:2];
  localparam logic [2:0] WordNodes = RegComputeNodes[4:2];
  localparam logic [2:0] WordCycles = RegComputeCycles[4:2];
  localparam logic [2:0] WordSignature = RegComputeSignature[4:2];
  localparam int unsigned MapPortLow = 16;

  typedef enum logic [1:0] {
    ReadbackIdle,
    ReadbackWait,
    ReadbackDone
  } readback_state_e;

  logic data_selected;

  logic shadow_bank;
  logic shadow_writing;
  logic shadow_ready;
  logic unit_holds_bank;
  agr_bank_info_t active_info;
  agr_bank_info_t shadow_info;
  logic commit_refused_q;
  logic commit_refused;
  logic begin_refused_q;
  logic begin_refused;

  readback_state_e readback_state_q;
  agr_table_entry_t [1:0] readback_data_q;

  logic [PairWidth-1:0] table_addr_q;
  logic table_write_valid_q;
  logic [PairWidth-1:0] table_write_pair_q;
  agr_table_entry_t [1:0] table_write_entries_q;
  logic table_begin_q;
  logic table_finish_q;
  logic table_dirs_valid_q;
  logic table_commit;
  agr_epoch_t table_epoch_q;
  logic [NumTorusPorts-1:0] table_dirs_q;
  logic table_readback_q;

  assign data_selected = select_i && word_i == WordData;

  // table source and compute start
  logic source_hardware_q;
  logic compute_start_q;
  agr_epoch_t compute_start_epoch_q;

  // map field access
  logic map_data_selected;
  logic map_waiting_q;
  logic map_error;
  logic map_valid_q;
  logic map_write_q;
  agr_map_field_t map_field_q;
  agr_node_t map_row_q;
  logic [PortWidth-1:0] map_port_q;

  assign map_data_selected = map_select_i && word_i == WordMapData;
  assign map_error = map_data_selected && !map_waiting_q &&
      (map_busy_i || compute_status_i.busy || map_port_q >= PortWidth'(NumTorusPorts));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_waiting_q <= 1'b0;
      map_valid_q <= 1'b0;
      map_write_q <= 1'b0;
      map_field_q <= '0;
      map_row_q <= '0;
      map_port_q <= '0;
    end else begin
      map_valid_q <= 1'b0;
      if (map_waiting_q) begin
        map_waiting_q <= !map_done_i;
      end else if (access_i && map_data_selected) begin
        map_waiting_q <= 1'b1;
        map_valid_q   <= 1'b1;
        map_write_q   <= write_i;
        map_field_q   <= wdata_i[MapFieldWidth-1:0];
      end
      if (write_done_i && map_select_i && word_i == WordMapAddr) begin
        map_row_q  <= wdata_i[NodeWidth-1:0];
        map_port_q <= wdata_i[MapPortLow+:PortWidth];
      end
    end
  end

  assign map_valid_o = map_valid_q;
  assign map_write_o = map_write_q;
  assign map_row_o = map_row_q;
  assign map_port_o = map_port_q;
  assign map_field_o = map_field_q;

  // bank view
  assign shadow_bank = ~table_state_i.active_bank;
  assign active_info = table_state_i.bank[table_state_i.active_bank];
  assign shadow_info = table_state_i.bank[shadow_bank];
  assign shadow_writing = shadow_info.state == BankWriting;
  assign shadow_ready = shadow_info.state == BankReady;
  assign unit_holds_bank = compute_status_i.busy || compute_status_i.ready;

  always_comb begin
    error_o = 1'b0;
    if (select_i) begin
      unique case (word_i)
        WordCtrl:
        error_o = write_i && (unit_holds_bank || (wdata_i[1] && (wdata_i[0] || !shadow_writing)));
        WordDirs: error_o = write_i && (unit_holds_bank || !shadow_writing);
        WordData:
        // a read while the unit writes would wait behind its pair writes, so it is refused
        error_o = write_i ? unit_holds_bank || !shadow_writing :
            compute_status_i.busy || !(shadow_writing || shadow_ready);
        default: error_o = 1'b0;
      endcase
    end
    if (compute_select_i && write_i) begin
      unique case (word_i)
        WordSource: error_o = window_open_i || shadow_writing || compute_status_i.busy;
        WordStart:  error_o = !source_hardware_q;
        default:    error_o = 1'b0;
      endcase
    end
    if (map_error) begin
      error_o = 1'b1;
    end
  end

  assign wait_o = (read_i && data_selected && readback_state_q != ReadbackDone) ||
      (access_i && map_data_selected && !(map_waiting_q && map_done_i));

  // read-back wait states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_state_q <= ReadbackIdle;
      table_readback_q <= 1'b0;
      readback_data_q  <= '0;
    end else begin
      table_readback_q <= 1'b0;
      unique case (readback_state_q)
        ReadbackIdle: begin
          if (read_i && data_selected) begin
            table_readback_q <= 1'b1;
            readback_state_q <= ReadbackWait;
          end
        end
        ReadbackWait: begin
          if (table_readback_valid_i) begin
            readback_data_q  <= table_readback_i;
            readback_state_q <= ReadbackDone;
          end
        end
        ReadbackDone: begin
          readback_state_q <= ReadbackIdle;
        end
        default: readback_state_q <= ReadbackIdle;
      endcase
    end
  end

  // The commit goes to the table manager in its access phase, so the swap is on the edge that
  // ends it and routing sees the new bank in the next cycle, like any other register write.
  assign table_commit = write_done_i && select_i && word_i == WordCommit;

  // strobes, one cycle after the access phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_begin_q <= 1'b0;
      table_finish_q <= 1'b0;
      table_dirs_valid_q <= 1'b0;
      table_write_valid_q <= 1'b0;
      table_addr_q <= '0;
    end else begin
      table_begin_q <= 1'b0;
      table_finish_q <= 1'b0;
      table_dirs_valid_q <= 1'b0;
      table_write_valid_q <= 1'b0;
      if (write_done_i && select_i) begin
        unique case (word_i)
          WordCtrl: begin
            table_begin_q  <= wdata_i[0];
            table_finish_q <= wdata_i[1];
            if (wdata_i[0]) begin
              table_addr_q <= '0;
            end
          end
          WordDirs: table_dirs_valid_q <= 1'b1;
          WordAddr: table_addr_q <= wdata_i[PairWidth-1:0];
          WordData: begin
            table_write_valid_q <= 1'b1;
            table_addr_q <= table_addr_q + PairWidth'(1);
          end
          default:  ;
        endcase
      end
    end
  end

  // payload of the strobes, held between them
  always_ff @(posedge clk_i) begin
    if (write_done_i && select_i) begin
      unique case (word_i)
        WordCtrl: table_epoch_q <= wdata_i[15:8];
        WordDirs: table_dirs_q <= wdata_i[NumTorusPorts-1:0];
        WordData: begin
          table_write_pair_q <= table_addr_q;
          table_write_entries_q <= {wdata_i[16+:TableEntryWidth], wdata_i[0+:TableEntryWidth]};
        end
        default:  ;
      endcase
    end
  end

  assign table_write_o = '{
          valid: table_write_valid_q,
          pair: table_write_pair_q,
          entries: table_write_entries_q
      };
  assign table_begin_o = table_begin_q;
  assign table_begin_epoch_o = table_epoch_q;
  assign table_dirs_valid_o = table_dirs_valid_q;
  assign table_dirs_o = table_dirs_q;
  assign table_finish_o = table_finish_q;
  assign table_commit_o = table_commit;
  assign table_commit_epoch_o = wdata_i[EpochNumWidth-1:0];
  assign table_readback_o = table_readback_q;
  assign table_readback_pair_o = table_addr_q;

  // table source and compute start, the start one cycle after the access phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_hardware_q <= 1'b0;
      compute_start_q <= 1'b0;
      compute_start_epoch_q <= '0;
    end else begin
      compute_start_q <= 1'b0;
      if (write_done_i && compute_select_i) begin
        unique case (word_i)
          WordSource: source_hardware_q <= wdata_i[0];
          WordStart: begin
            compute_start_q <= 1'b1;
            compute_start_epoch_q <= wdata_i[EpochNumWidth-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  assign compute_start_o = compute_start_q;
  assign compute_start_epoch_o = compute_start_epoch_q;

  // commit outcome, shown at once so the next transfer sees it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_refused_q <= 1'b0;
    end else if (table_commit_refused_i) begin
      commit_refused_q <= 1'b1;
    end else if (table_commit_done_i) begin
      commit_refused_q <= 1'b0;
    end
  end

  // a begin clears the flag as it is sent, and a refusal comes one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begin_refused_q <= 1'b0;
    end else if (table_begin_refused_i) begin
      begin_refused_q <= 1'b1;
    end else if (table_begin_q) begin
      begin_refused_q <= 1'b0;
    end
  end

  assign begin_refused  = table_begin_refused_i || begin_refused_q;

  assign commit_refused = table_commit_refused_i || (commit_refused_q && !table_commit_done_i);

  // read data
  always_comb begin
    rdata_o = '0;
    if (compute_select_i) begin
      unique case (word_i)
        WordSource: rdata_o[0] = source_hardware_q;
        WordComputeStatus: begin
          rdata_o[0] = compute_status_i.busy;
          rdata_o[1] = compute_status_i.ready;
          rdata_o[2] = compute_status_i.refused;
          rdata_o[15:8] = compute_status_i.epoch;
          rdata_o[31:16] = compute_status_i.restarts;
        end
        WordNodes: rdata_o = data_t'(compute_status_i.nodes);
        WordCycles: rdata_o = data_t'(compute_status_i.cycles);
        WordSignature: rdata_o = data_t'(compute_status_i.signature);
        default: rdata_o = '0;
      endcase
    end else if (map_select_i) begin
      unique case (word_i)
        WordMapAddr: begin
          rdata_o[NodeWidth-1:0] = map_row_q;
          rdata_o[MapPortLow+:PortWidth] = map_port_q;
        end
        WordMapData: rdata_o = data_t'(map_field_i);
        WordMapStatus: rdata_o[0] = map_busy_i;
        default: rdata_o = '0;
      endcase
    end else begin
      unique case (word_i)
        WordDirs: rdata_o = data_t'(shadow_info.up_dirs);
        WordAddr: rdata_o = data_t'(table_addr_q);
        WordData: rdata_o = {6'b0, readback_data_q[1], 6'b0, readback_data_q[0]};
        WordEpoch: begin
          rdata_o[7:0]  = active_info.epoch;
          rdata_o[15:8] = shadow_info.epoch;
        end
        WordStatus: begin
          rdata_o[0] = active_info.state == BankActive;
          rdata_o[1] = table_state_i.active_bank;
          rdata_o[5:4] = active_info.epoch[EpochWidth-1:0];
          rdata_o[9:8] = shadow_info.state;
          rdata_o[13:12] = shadow_info.epoch[EpochWidth-1:0];
          rdata_o[16] = commit_refused;
          rdata_o[17] = begin_refused;
          rdata_o[29:24] = active_info.up_dirs;
        end
        default:  rdata_o = '0;
      endcase
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [6:0] table_strobes;

  assign table_strobes = {
    compute_start_q,
    table_begin_q,
    table_finish_q,
    table_dirs_valid_q,
    table_commit,
    table_write_valid_q,
    table_readback_q
  };

  default clocking @(posedge clk_i);
  endclocking

  // the reset only disables the checks, it is not sampled as data
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_readback_only_when_waiting :
  assert property (table_readback_valid_i |-> readback_state_q == ReadbackWait);
  a_one_table_strobe :
  assert property ($onehot0(table_strobes));
  a_map_done_when_waiting :
  assert property (map_done_i |-> map_waiting_q);
  a_map_no_request_when_busy :
  assert property (map_valid_q |-> !$past(map_busy_i));
  a_start_only_in_hardware_source :
  assert property (compute_start_q |-> source_hardware_q);
  a_no_table_write_while_unit_holds :
  assert property (table_write_valid_q || table_dirs_valid_q || table_begin_q || table_finish_q
                   |-> !$past(
      unit_holds_bank
  ));
`endif

endmodule

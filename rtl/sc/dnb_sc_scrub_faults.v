// =============================================================================
// dnb_sc_scrub_faults.v : hard faults, mirror repair and scrub events
// =============================================================================

module dnb_sc_scrub_faults #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input wire clk,
    input wire rst_n,

    input wire scrub_enable,

    // Array rows
    input wire [  BANKS*ROWS-1:0] ta_row_fault,
    input wire [  BANKS*ROWS-1:0] ta_row_error,
    input wire [BANKS*ROWS*3-1:0] ta_row_state,
    input wire [  BANKS*ROWS-1:0] content_select,
    input wire                    op_idle,

    // Mirror entries in error
    input wire [        BANKS*ROWS-1:0] mr_illegal,
    input wire                          mirror_found,
    input wire [$clog2(BANKS*ROWS)-1:0] mirror_row,

    // Sequencer events
    input wire [$clog2(BANKS*ROWS)-1:0] item_row,
    input wire                          shadow_written,
    input wire                          row_granted,
    input wire                          hard_found,
    input wire                          fix_from_row,
    input wire                          fix_poisons,
    input wire [                   6:0] shadow_lanes,

    // Hard faults
    output reg [BANKS*ROWS-1:0] hard_q,
    output reg                  sc_ue_hard_fault,

    // Mirror repair
    output wire                          mr_repair,
    output wire [$clog2(BANKS*ROWS)-1:0] mr_repair_row,
    output wire [                   2:0] mr_repair_state,
    output wire                          mr_repair_poison,

    // Error events
    output reg        sc_err_valid,
    output reg [ 3:0] sc_err_source,
    output reg [ 1:0] sc_err_kind,
    output reg [15:0] sc_err_location,
    output reg [15:0] sc_err_info
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENTRIES = BANKS * ROWS;
  localparam AW = $clog2(ENTRIES);
  localparam LOCATION_PAD = 16 - AW;

  // ===========================================================================
  // Hard fault record
  // ===========================================================================
  // A row leaves the record when anyone rewrites its contents.
  always @(posedge clk or negedge rst_n) begin : p_hard
    integer e;
    if (!rst_n) begin
      hard_q <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (content_select[e]) begin
          hard_q[e] <= 1'b0;
        end else if (hard_found && item_row == e[AW-1:0]) begin
          hard_q[e] <= 1'b1;
        end
      end
    end
  end

  // Raised while every row in error is a known hard fault
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_ue_hard_fault <= 1'b0;
    end else begin
      sc_ue_hard_fault <= (|ta_row_fault) & ~(|(ta_row_fault & ~hard_q));
    end
  end

  // ===========================================================================
  // Mirror repair from a legal array state
  // ===========================================================================
  // The row is looked up in a cycle without an array operation and written
  // in the next such cycle, so neither copy can change in between. The
  // repair yields the event register to the sequencer.
  wire sequencer_event = shadow_written | row_granted | hard_found;

  reg repair_ready;
  reg [AW-1:0] repair_row;
  reg [DNB_STATE_W-1:0] repair_state;
  reg repair_poison;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_ready  <= 1'b0;
      repair_row    <= {AW{1'b0}};
      repair_state  <= DNB_ST_FREE;
      repair_poison <= 1'b0;
    end else begin
      repair_ready  <= scrub_enable & mirror_found & op_idle & ~mr_repair
                     & mr_illegal[mirror_row] & ~ta_row_fault[mirror_row];
      repair_row <= mirror_row;
      repair_state <= ta_row_state[mirror_row*DNB_STATE_W+:DNB_STATE_W];
      repair_poison <= ta_row_error[mirror_row];
    end
  end

  assign mr_repair = repair_ready & op_idle & ~sequencer_event;
  assign mr_repair_row = repair_row;
  assign mr_repair_state = repair_state;
  assign mr_repair_poison = repair_poison;

  // ===========================================================================
  // Error events
  // ===========================================================================
  // The shadow store logs every error that a read of it finds, this one's
  // included, so a shadow write-back adds a record only where it rebuilds an
  // uncorrectable word from a row with good parity.
  wire shadow_rebuilt = shadow_written & fix_from_row & ~fix_poisons;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_err_valid    <= 1'b0;
      sc_err_source   <= DNB_ES_ARRAY;
      sc_err_kind     <= DNB_EK_CORRECTED;
      sc_err_location <= 16'd0;
      sc_err_info     <= 16'd0;
    end else begin
      sc_err_valid <= shadow_rebuilt | row_granted | hard_found | mr_repair;
      sc_err_info  <= 16'd0;
      if (shadow_rebuilt) begin
        sc_err_source   <= DNB_ES_SHADOW;
        sc_err_kind     <= DNB_EK_CORRECTED;
        sc_err_location <= {{LOCATION_PAD{1'b0}}, item_row};
        sc_err_info     <= {{(16 - DNB_SHADOW_LANES) {1'b0}}, shadow_lanes};
      end else if (row_granted) begin
        sc_err_source   <= DNB_ES_ARRAY;
        sc_err_kind     <= fix_poisons ? DNB_EK_POISONED : DNB_EK_CORRECTED;
        sc_err_location <= {{LOCATION_PAD{1'b0}}, item_row};
      end else if (hard_found) begin
        sc_err_source   <= DNB_ES_ARRAY;
        sc_err_kind     <= DNB_EK_HARD_FAULT;
        sc_err_location <= {{LOCATION_PAD{1'b0}}, item_row};
      end else if (mr_repair) begin
        sc_err_source   <= DNB_ES_MIRROR;
        sc_err_kind     <= DNB_EK_CORRECTED;
        sc_err_location <= {{LOCATION_PAD{1'b0}}, repair_row};
      end
    end
  end

endmodule

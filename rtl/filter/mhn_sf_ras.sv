module mhn_sf_ras
  import mhn_pkg::*;
  import mhn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // one record per lookup that found an error
    input  logic                                push_valid,
    input  sf_ras_record_t                      push_record,
    output logic                                push_ready,
    output logic           [SF_RAS_COUNT_W-1:0] count,

    output ras_event_t sf_reg_ras
);

  logic fifo_out_valid;
  logic fifo_out_ready;
  sf_ras_record_t fifo_out_record;

  logic [SF_WAYS-1:0] corrected_q;
  logic [SF_WAYS-1:0] uncorrected_q;
  logic [SF_WAYS-1:0][SF_ECC_W-1:0] syndrome_q;
  logic [SF_SET_W-1:0] set_q;
  logic [SF_WAYS-1:0] pending;
  logic [SF_WAYS-1:0] report;
  logic [SF_WAY_W-1:0] report_way;
  logic last_report;
  ras_event_t ras_q;
  ras_event_t ras_next;

  mhn_fifo #(
      .WIDTH($bits(sf_ras_record_t)),
      .DEPTH(SF_RAS_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_record),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_record),
      .count    (count)
  );

  // one event per cycle, lower way first
  assign pending = corrected_q | uncorrected_q;
  assign report = pending & (~pending + 1'b1);
  assign last_report = (pending == report);
  assign fifo_out_ready = last_report;

  always_comb begin
    report_way = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (report[way]) begin
        report_way = SF_WAY_W'(way);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q   <= '0;
      uncorrected_q <= '0;
    end else if (last_report && fifo_out_valid) begin
      corrected_q   <= fifo_out_record.errors.corrected;
      uncorrected_q <= fifo_out_record.errors.uncorrected;
    end else if (pending != '0) begin
      corrected_q   <= corrected_q & ~report;
      uncorrected_q <= uncorrected_q & ~report;
    end
  end

  always_ff @(posedge clk) begin
    if (last_report && fifo_out_valid) begin
      set_q <= fifo_out_record.set;
      syndrome_q <= fifo_out_record.errors.syndrome;
    end
  end

  // the set goes in the low line address bits, and info holds the way and the
  // syndrome
  always_comb begin
    ras_next = '0;
    ras_next.valid = (pending != '0);
    ras_next.kind = ((uncorrected_q & report) != '0) ? RAS_SF_UNCORRECTED : RAS_SF_CORRECTED;
    ras_next.line_addr = LINE_ADDR_W'(set_q);
    ras_next.info[SF_WAY_W-1:0] = report_way;
    ras_next.info[SF_WAY_W+:SF_ECC_W] = syndrome_q[report_way];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_q <= '0;
    end else begin
      ras_q <= ras_next;
    end
  end

  assign sf_reg_ras = ras_q;

endmodule

// Outstanding-tag table

module lpc_tag_table #(
  parameter  int unsigned NUM_TAGS  = 4096,
  localparam int unsigned TagIndexW = $clog2(NUM_TAGS)
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [TagIndexW-1:0] check_tag,
  output logic                 check_outstanding,
  input  logic                 set_valid,
  input  logic [TagIndexW-1:0] set_tag,
  input  logic                 clear_ndr_valid,
  input  logic [TagIndexW-1:0] clear_ndr_tag,
  input  logic                 clear_drs_valid,
  input  logic [TagIndexW-1:0] clear_drs_tag
);

  logic [NUM_TAGS-1:0] outstanding_q;
  logic [NUM_TAGS-1:0] set_mask;
  logic [NUM_TAGS-1:0] clear_mask;

  assign check_outstanding = outstanding_q[check_tag];

  // Decode set and clear
  always_comb begin
    set_mask   = '0;
    clear_mask = '0;
    if (set_valid) begin
      set_mask[set_tag] = 1'b1;
    end
    if (clear_ndr_valid) begin
      clear_mask[clear_ndr_tag] = 1'b1;
    end
    if (clear_drs_valid) begin
      clear_mask[clear_drs_tag] = 1'b1;
    end
  end

  // Update the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (set_valid || clear_ndr_valid || clear_drs_valid) begin
      outstanding_q <= (outstanding_q | set_mask) & ~clear_mask;
    end
  end

endmodule

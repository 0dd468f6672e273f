// Valid/ready register slice with a skid entry. in_ready comes straight from
// a flop, so the slice breaks the ready path as well as the data path, and it
// still passes one transfer per cycle.
module cbt_reg_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_fire;
  logic             main_free;
  logic             main_load;
  logic             skid_load;

  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

  // Main takes the skid entry first, else the input; the skid catches an
  // input that arrives while main is held
  assign in_fire   = in_valid && !skid_valid_q;
  assign main_free = !main_valid_q || out_ready;
  assign main_load = main_free && (skid_valid_q || in_fire);
  assign skid_load = in_fire && !main_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid_q <= skid_valid_q || in_fire;
      end
      if (main_free) begin
        skid_valid_q <= 1'b0;
      end else if (skid_load) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule

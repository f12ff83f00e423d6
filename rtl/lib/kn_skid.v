// Two-entry skid buffer with registered valid and ready
module kn_skid #(
    parameter WIDTH = 8
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg              main_valid_reg;
  reg  [WIDTH-1:0] main_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              ready_reg;

  wire             push = s_valid && ready_reg;
  wire             pop = main_valid_reg && m_ready;

  // Next state
  reg              main_valid_next;
  reg              skid_valid_next;
  reg              main_load_input;
  reg              main_load_skid;
  reg              skid_load;

  always @* begin
    main_valid_next = main_valid_reg;
    skid_valid_next = skid_valid_reg;
    main_load_input = 1'b0;
    main_load_skid  = 1'b0;
    skid_load       = 1'b0;

    if (skid_valid_reg) begin
      if (pop) begin
        main_load_skid  = 1'b1;
        skid_valid_next = 1'b0;
      end
    end else if (push) begin
      if (!main_valid_reg || pop) begin
        main_load_input = 1'b1;
        main_valid_next = 1'b1;
      end else begin
        skid_load       = 1'b1;
        skid_valid_next = 1'b1;
      end
    end else if (pop) begin
      main_valid_next = 1'b0;
    end
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b0;
    end else begin
      main_valid_reg <= main_valid_next;
      skid_valid_reg <= skid_valid_next;
      ready_reg      <= !skid_valid_next;
    end
  end

  // Data
  always @(posedge clk) begin
    if (main_load_input) main_data_reg <= s_data;
    else if (main_load_skid) main_data_reg <= skid_data_reg;
    if (skid_load) skid_data_reg <= s_data;
  end

  assign s_ready = ready_reg;
  assign m_valid = main_valid_reg;
  assign m_data  = main_data_reg;

endmodule

  // Controller reads in flight

  function automatic [2:0] phases;
    input [3:0] bits;
    phases = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
  endfunction

  reg past_mc;
  reg past_rst_n;
  reg [8:0] ctrl_owed;

  wire [8:0] ctrl_issued = (past_rst_n && past_mc) ? {6'd0, phases(gold_phy_dfi_rddata_en)} : 9'd0;
  wire [8:0] ctrl_open = ctrl_owed + ctrl_issued;
  wire [8:0] ctrl_returned = blk_rd_busy ? 9'd0 : {6'd0, phases(phy_dfi_rddata_valid)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_mc <= 1'b0;
      past_rst_n <= 1'b0;
      ctrl_owed <= 9'd0;
    end else begin
      past_mc <= own_state == 2'd2;
      past_rst_n <= 1'b1;
      ctrl_owed <= ctrl_open - ctrl_returned;
    end
  end

  // Return only reads in flight, and start none near the top of the count
  always @(*) begin
    if (rst_n) assume (ctrl_returned <= ctrl_open);
    if (ctrl_open > 9'd247) assume (mc_dfi_rddata_en == 4'd0);
  end

  // Tie each copy's own count to the tracked one, the lemma of the register stage proof
  always @(*) begin
    if (rst_n && past_rst_n) begin
      l_gold_count : assert ({3'd0, u_gold.ctrl_rd_q} == {3'd0, ctrl_owed} + {12'd0, u_gold.rd_ret_q});
      l_gate_count : assert ({3'd0, u_gate.ctrl_rd_q} == {3'd0, ctrl_owed} + {12'd0, u_gate.rd_ret_q});
    end
  end

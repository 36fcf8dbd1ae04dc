// SYNDROME ANSWERS
// bgn_syn answers each page that the command unit streamed, once and in order, and never a page
// without a job. Pages are counted at the falling edge, where the handshakes are decided.
integer page_head;
integer page_tail;
reg [2:0] page_queue[0:63];

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    page_head = 0;
    page_tail = 0;
  end else begin
    if (cmd_col_valid && cmd_col_last) begin
      page_queue[page_tail%64] = cmd_col_page;
      page_tail = page_tail + 1;
    end
    if (syn_page_valid) page_head = page_head + 1;
  end
end

task unit_protocol;
  begin
    syn_page_valid = page_head != page_tail && ($random(seed) % 2 == 0);
    syn_page_idx   = page_queue[page_head%64];
  end
endtask

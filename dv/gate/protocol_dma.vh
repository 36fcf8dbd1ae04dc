// AXI4 SLAVE
// B only for a burst whose AW and last W beat were taken, R only for an accepted AR, RLAST on the
// last beat of each burst. Handshakes are counted at the falling edge, where they are decided.
integer write_bursts;
integer write_lasts;
integer write_responses;
integer read_head;
integer read_tail;
integer read_beat;
reg [7:0] read_len[0:63];

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    write_bursts = 0;
    write_lasts = 0;
    write_responses = 0;
    read_head = 0;
    read_tail = 0;
    read_beat = 0;
  end else begin
    if (m_axi_awvalid && m_axi_awready) write_bursts = write_bursts + 1;
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) write_lasts = write_lasts + 1;
    if (m_axi_bvalid && m_axi_bready) write_responses = write_responses + 1;
    if (m_axi_arvalid && m_axi_arready) begin
      read_len[read_tail%64] = m_axi_arlen;
      read_tail = read_tail + 1;
    end
    if (m_axi_rvalid && m_axi_rready) begin
      if (m_axi_rlast) begin
        read_head = read_head + 1;
        read_beat = 0;
      end else begin
        read_beat = read_beat + 1;
      end
    end
  end
end

task unit_protocol;
  begin
    if (write_responses >= write_bursts || write_responses >= write_lasts) m_axi_bvalid = 1'b0;
    m_axi_bid = 4'd1;
    if (read_head == read_tail) m_axi_rvalid = 1'b0;
    m_axi_rlast = read_head != read_tail && read_beat == read_len[read_head%64];
    m_axi_rid = 4'd0;
  end
endtask

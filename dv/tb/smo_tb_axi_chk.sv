// AXI4 protocol checks on the block's manager port
module smo_tb_axi_chk
  import smo_pkg::*;
  import smo_tb_pkg::smo_tb_assert_fail;
(
    smo_tb_axi_if axi
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_READ_BEATS = 24;
  localparam int unsigned MAX_WRITE_BEATS = 16;

  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  bit [SMO_AXI_READ_IDS-1:0] read_id_busy;

  wire ar_fire = axi.arvalid && axi.arready;
  wire r_fire = axi.rvalid && axi.rready;
  wire aw_fire = axi.awvalid && axi.awready;
  wire w_fire = axi.wvalid && axi.wready;
  wire b_fire = axi.bvalid && axi.bready;

  default clocking cb @(posedge axi.clk);
  endclocking
  default disable iff (!axi.rst_n);

  // Read address channel
  a_ar_stable :
  assert property (axi.arvalid && !axi.arready |=> axi.arvalid && $stable(
      {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst}
  ))
  else smo_tb_assert_fail($sformatf("AXI: AR changed or dropped before arready"));
  a_ar_fields :
  assert property (axi.arvalid |-> axi.arsize == SMO_AXI_SIZE_BEAT && axi.arburst == SMO_AXI_BURST_INCR &&
                   axi.arcache == SMO_AXI_CACHE && axi.arprot == 3'b000 && !axi.arlock && axi.arqos == 4'd0)
  else
    smo_tb_assert_fail($sformatf(
                       "AXI: AR attributes arsize=%0d arburst=%0d arcache=%0h",
                       axi.arsize,
                       axi.arburst,
                       axi.arcache
                       ));
  a_ar_len :
  assert property (axi.arvalid |-> axi.arlen < MAX_READ_BEATS)
  else smo_tb_assert_fail($sformatf("AXI: arlen %0d above 23", axi.arlen));
  a_ar_align :
  assert property (axi.arvalid |-> axi.araddr[5:0] == 6'd0)
  else smo_tb_assert_fail($sformatf("AXI: araddr %h not beat aligned", axi.araddr));
  a_ar_page :
  assert property (axi.arvalid |-> (int'(axi.araddr[11:0]) + (int'(axi.arlen) + 1) * SMO_BEAT_BYTES) <= PAGE_BYTES)
  else
    smo_tb_assert_fail($sformatf(
                       "AXI: read burst at %h len %0d crosses 4 KiB", axi.araddr, axi.arlen));
  a_ar_id_free :
  assert property (ar_fire |-> !read_id_busy[axi.arid])
  else smo_tb_assert_fail($sformatf("AXI: second read burst on ID %0d", axi.arid));
  a_reads_limit :
  assert property (ar_fire |-> reads_outstanding < SMO_AXI_READ_IDS)
  else smo_tb_assert_fail($sformatf("AXI: more than 32 reads outstanding"));

  // Write address and data channels
  a_aw_stable :
  assert property (axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst}
  ))
  else smo_tb_assert_fail($sformatf("AXI: AW changed or dropped before awready"));
  a_w_stable :
  assert property (axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ))
  else smo_tb_assert_fail($sformatf("AXI: W changed or dropped before wready"));
  a_aw_fields :
  assert property (axi.awvalid |-> axi.awid == '0 && axi.awsize == SMO_AXI_SIZE_BEAT &&
                   axi.awburst == SMO_AXI_BURST_INCR && axi.awcache == SMO_AXI_CACHE &&
                   axi.awprot == 3'b000 && !axi.awlock && axi.awqos == 4'd0)
  else
    smo_tb_assert_fail(
        $sformatf(
        "AXI: AW attributes awid=%0d awsize=%0d awburst=%0d", axi.awid, axi.awsize, axi.awburst));
  a_aw_len :
  assert property (axi.awvalid |-> axi.awlen < MAX_WRITE_BEATS)
  else smo_tb_assert_fail($sformatf("AXI: awlen %0d above 15", axi.awlen));
  a_aw_page :
  assert property (axi.awvalid |->
                   (int'({axi.awaddr[11:6], 6'd0}) + (int'(axi.awlen) + 1) * SMO_BEAT_BYTES) <= PAGE_BYTES)
  else
    smo_tb_assert_fail($sformatf(
                       "AXI: write burst at %h len %0d crosses 4 KiB", axi.awaddr, axi.awlen));
  a_writes_limit :
  assert property (aw_fire |-> writes_outstanding < SMO_AXI_MAX_WRITES)
  else smo_tb_assert_fail($sformatf("AXI: more than 128 writes outstanding"));
  // Responses only for outstanding bursts
  a_r_known :
  assert property (r_fire |-> read_id_busy[axi.rid])
  else smo_tb_assert_fail($sformatf("AXI: R beat on idle ID %0d", axi.rid));
  a_b_known :
  assert property (b_fire |-> writes_outstanding > 0)
  else smo_tb_assert_fail($sformatf("AXI: B with no write outstanding"));

  always_ff @(posedge axi.clk or negedge axi.rst_n) begin
    if (!axi.rst_n) begin
      reads_outstanding <= 0;
      writes_outstanding <= 0;
      read_id_busy <= '0;
    end else begin
      reads_outstanding  <= reads_outstanding + int'(ar_fire) - int'(r_fire && axi.rlast);
      writes_outstanding <= writes_outstanding + int'(aw_fire) - int'(b_fire);
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        if (ar_fire && axi.arid == id) read_id_busy[id] <= 1'b1;
        else if (r_fire && axi.rlast && axi.rid == id) read_id_busy[id] <= 1'b0;
      end
    end
  end

  // WLAST and first-beat strobes against the AW they belong to (W may lead AW)
  int unsigned aw_beats_q[$];
  int unsigned aw_offset_q[$];
  int unsigned w_beats_q[$];
  smo_strb_t w_first_strb_q[$];
  int unsigned w_beat_count;

  always @(posedge axi.clk or negedge axi.rst_n) begin
    if (!axi.rst_n) begin
      aw_beats_q.delete();
      aw_offset_q.delete();
      w_beats_q.delete();
      w_first_strb_q.delete();
      w_beat_count = 0;
    end else begin
      if (aw_fire) begin
        aw_beats_q.push_back(int'(axi.awlen) + 1);
        aw_offset_q.push_back(int'(axi.awaddr[5:0]));
      end
      if (w_fire) begin
        if (w_beat_count == 0) w_first_strb_q.push_back(axi.wstrb);
        w_beat_count++;
        if (axi.wlast) begin
          w_beats_q.push_back(w_beat_count);
          w_beat_count = 0;
        end else if (aw_beats_q.size() > w_beats_q.size() &&
                     w_beat_count >= aw_beats_q[w_beats_q.size()]) begin
          a_wlast_missing :
          assert (0)
          else
            smo_tb_assert_fail(
                $sformatf("AXI: W burst of %0d beats has no WLAST on its last beat", w_beat_count));
        end
      end
      while (aw_beats_q.size() > 0 && w_beats_q.size() > 0) begin
        a_wlast_position :
        assert (aw_beats_q[0] == w_beats_q[0])
        else
          smo_tb_assert_fail(
              $sformatf("AXI: WLAST after %0d beats, AWLEN gives %0d", w_beats_q[0], aw_beats_q[0]
              ));
        a_w_strobe_offset :
        assert ((w_first_strb_q[0] & ((64'd1 << aw_offset_q[0]) - 64'd1)) == '0)
        else
          smo_tb_assert_fail(
              $sformatf("AXI: first W beat strobes bytes below AWADDR offset %0d", aw_offset_q[0]));
        void'(aw_beats_q.pop_front());
        void'(aw_offset_q.pop_front());
        void'(w_beats_q.pop_front());
        void'(w_first_strb_q.pop_front());
      end
    end
  end

endmodule

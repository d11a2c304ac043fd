module tb_host_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 31:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 31:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  // knobs, in percent and cycles
  int unsigned ready_pct = 70;
  int unsigned rvalid_pct = 80;
  int unsigned lat_min = 2;
  int unsigned lat_max = 40;

  // protocol faults seen, read by the testbench
  int unsigned faults = 0;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned aw_count = 0;

  // memory, one 128-bit word per 16-byte address
  logic [127:0] mem[bit [27:0]];

  // one-shot error responses by 16-byte address
  logic [1:0] wr_err[bit [27:0]];
  logic [1:0] rd_err[bit [27:0]];

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
  } req_t;

  typedef struct {
    logic [3:0]   id;
    logic [1:0]   resp;
    logic [31:0]  addr;
    longint       due;
    logic [511:0] data;
  } bres_t;

  req_t aw_q[$];
  logic [127:0] wd_q[$];
  logic wl_q[$];
  bres_t b_q[$];
  req_t ar_q[$];
  longint ar_due[$];

  longint cycle = 0;
  int r_beat = 0;

  function automatic logic [127:0] fill_word(logic [27:0] a);
    return {a ^ 28'h5A5A5A5, 4'hC, ~a, 4'h3, a * 28'd77, 4'h9, a + 28'd12345, 4'h6};
  endfunction

  function automatic logic [127:0] peek(logic [31:0] addr);
    logic [27:0] a = addr[31:4];
    if (mem.exists(a)) return mem[a];
    return fill_word(a);
  endfunction

  function automatic void poke(logic [31:0] addr, logic [127:0] data);
    mem[addr[31:4]] = data;
  endfunction

  function automatic int unsigned lat();
    return lat_min + ($urandom % (lat_max - lat_min + 1));
  endfunction

  function automatic void fault(string msg);
    faults++;
    $display("%0t memory model: %s", $time, msg);
  endfunction

  // the interconnect is reset with the block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      aw_q.delete();
      wd_q.delete();
      wl_q.delete();
      b_q.delete();
      ar_q.delete();
      ar_due.delete();
      r_beat = 0;
    end else begin
      cycle++;

      // address and data acceptance
      if (awvalid && awready) begin
        automatic req_t rq;
        rq.id   = awid;
        rq.addr = awaddr;
        rq.len  = awlen;
        aw_q.push_back(rq);
        aw_count++;
        if (awsize != 3'd4 || awburst != 2'b01) fault("write burst attributes");
        if ((awaddr[11:0] + (awlen + 1) * 16) > 4096) fault("write burst crosses 4 KB");
      end
      if (wvalid && wready) begin
        wd_q.push_back(wdata);
        wl_q.push_back(wlast);
        if (wstrb != '1) fault("write strobes");
      end
      awready <= ($urandom % 100) < ready_pct;
      wready  <= ($urandom % 100) < ready_pct;

      // a burst is complete once its address and all its beats are here
      if (aw_q.size() > 0 && wd_q.size() >= aw_q[0].len + 1) begin
        automatic req_t  rq = aw_q.pop_front();
        automatic bres_t br;
        br.id   = rq.id;
        br.addr = rq.addr;
        br.due  = cycle + lat();
        br.data = '0;
        for (int i = 0; i <= rq.len; i++) begin
          automatic logic [127:0] d = wd_q.pop_front();
          automatic logic l = wl_q.pop_front();
          if (l != (i == rq.len)) fault($sformatf("wlast on beat %0d of %0d", i, rq.len + 1));
          if (i < 4) br.data[i*128+:128] = d;
        end
        if (wr_err.exists(rq.addr[31:4])) begin
          br.resp = wr_err[rq.addr[31:4]];
          wr_err.delete(rq.addr[31:4]);
        end else begin
          br.resp = 2'b00;
        end
        b_q.push_back(br);
      end

      // write responses: in order per ID, any order across IDs
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        automatic int pick = -1;
        automatic int tries[$];
        for (int i = 0; i < b_q.size(); i++) begin
          automatic bit older_same = 0;
          for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older_same = 1;
          if (!older_same && b_q[i].due <= cycle) tries.push_back(i);
        end
        if (tries.size() > 0 && ($urandom % 100) < rvalid_pct) begin
          pick = tries[$urandom%tries.size()];
        end
        if (pick >= 0) begin
          automatic bres_t br = b_q[pick];
          b_q.delete(pick);
          bvalid <= 1'b1;
          bid <= br.id;
          bresp <= br.resp;
          // the data lands when its response is given
          if (br.resp == 2'b00) begin
            for (int i = 0; i < 4; i++) mem[br.addr[31:4]+i] = br.data[i*128+:128];
          end
          writes_done++;
        end else if (bvalid && bready) begin
          bvalid <= 1'b0;
        end
      end

      // reads
      if (arvalid && arready) begin
        automatic req_t rq;
        rq.id   = arid;
        rq.addr = araddr;
        rq.len  = arlen;
        ar_q.push_back(rq);
        ar_due.push_back(cycle + lat());
        if (arsize != 3'd4 || arburst != 2'b01) fault("read burst attributes");
        if ((araddr[11:0] + (arlen + 1) * 16) > 4096) fault("read burst crosses 4 KB");
      end
      arready <= ($urandom % 100) < ready_pct;

      if (!rvalid || rready) begin
        if (ar_q.size() > 0 && ar_due[0] <= cycle && ($urandom % 100) < rvalid_pct) begin
          automatic logic [31:0] a = ar_q[0].addr + r_beat * 16;
          rvalid <= 1'b1;
          rid <= ar_q[0].id;
          rdata <= peek(a);
          if (rd_err.exists(a[31:4])) begin
            rresp <= rd_err[a[31:4]];
            rd_err.delete(a[31:4]);
          end else begin
            rresp <= 2'b00;
          end
          rlast <= (r_beat == ar_q[0].len);
          if (r_beat == ar_q[0].len) begin
            void'(ar_q.pop_front());
            void'(ar_due.pop_front());
            r_beat = 0;
            reads_done++;
          end else begin
            r_beat++;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  function automatic int unsigned pending();
    return aw_q.size() + wd_q.size() + b_q.size() + ar_q.size() + (bvalid ? 1 : 0) + (rvalid ? 1 : 0);
  endfunction

endmodule

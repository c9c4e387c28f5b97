// ----------------------------------------------------------------------------
// lsn_test_random_i8: constrained-random INT8 chains (1..3 layers, every
// layer in INT8 mode: VERSION 0x02 descriptors with CTRL.INT8, INT8 streams
// and blobs, NP up to 2*M/K) on the fixed seed +seed, +chains=<n> of them
// (default 6), each at its own address range with random AXI latency,
// backpressure on every channel and out-of-order answers. From the second
// chain on, one chain in three gets an error response by address range:
// SLVERR on the first layer's kernel blob, DECERR on its first input group,
// or SLVERR on the last layer's output; the model sees the same ranges and
// predicts the fault. After every chain the scoreboard checks outputs,
// write-backs, LAST_* registers and the written address ranges; the mode
// cover points are sampled and reported (not required: lsn_test_cover_i8
// steers at them).
// ----------------------------------------------------------------------------
class lsn_test_random_i8 extends lsn_test_base;
  int unsigned n_chains = 6;

  function new(lsn_env env_i, string name_i);
    super.new(env_i, name_i);
    void'($value$plusargs("chains=%d", n_chains));
  endfunction

  local function int unsigned pick_pct();
    int unsigned v[4] = '{100, 90, 70, 50};
    return v[$urandom_range(3, 0)];
  endfunction

  task run();
    env.start();
    env.init();
    for (int c = 0; c < int'(n_chains); c++) begin
      lsn_chain_seq chain = new();
      bit [39:0] base = {8'($urandom_range(254, 1)), 32'h0} + 40'(c) * 40'h0100_0000;
      bit [39:0] rlo[$], rhi[$], wlo[$], whi[$];
      int unsigned kind = 0;
      bit ok;
      chain.int8_sel = 1;
      if (!chain.randomize() || !chain.build()) begin
        fail($sformatf("chain %0d could not be randomized", c));
        return;
      end
      env.mem.rd_latency = $urandom_range(60, 4);
      env.mem.rd_jitter  = $urandom_range(10, 0);
      env.mem.wr_latency = $urandom_range(30, 2);
      env.mem.p_arready  = pick_pct();
      env.mem.p_rvalid   = pick_pct();
      env.mem.p_awready  = pick_pct();
      env.mem.p_wready   = pick_pct();
      env.mem.p_bvalid   = pick_pct();
      $display("[%s] chain %0d at %010h: %s", name, c, base, chain.sprint());
      env.load_chain(chain, base);
      if (c > 0 && $urandom_range(2, 0) == 0) kind = $urandom_range(3, 1);
      case (kind)
        1: begin
          rlo.push_back(env.bld.kbase[0] + 40'(env.bld.kbytes[0] / 2 / 16 * 16));
          rhi.push_back(rlo[0] + 40'd16);
          env.mem.add_rd_err(rlo[0], rhi[0], 2'b10);
        end
        2: begin
          rlo.push_back(env.bld.in_base[0]);
          rhi.push_back(env.bld.in_base[0] + 40'(env.bld.in_bytes[0]));
          env.mem.add_rd_err(rlo[0], rhi[0], 2'b11);
        end
        3: begin
          int last = chain.layers.size() - 1;
          wlo.push_back(env.bld.out_base[last]);
          whi.push_back(
              env.bld.out_base[last] + 40'(env.bld.out_stride[last] * env.bld.npass[last]));
          env.mem.add_wr_err(wlo[0], whi[0], 2'b10);
        end
        default: ;
      endcase
      if (kind != 0) $display("[%s] chain %0d: error range of kind %0d", name, c, kind);
      env.sb.predict(env.snapshot(rlo, rhi, wlo, whi), env.bld.head);
      env.mem.wr_log.delete();
      env.kick(env.bld.head);
      env.finish_chain(lsn_env::chain_budget(chain), ok);
      if (!ok) return;
      env.check_chain();
      env.mem.clear_ranges();
    end
  endtask
endclass

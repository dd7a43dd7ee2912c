// Reference model for the km_tt_sched unit bench: line timing per rate, the projection of the
// specification [T2], due, cut and abort-tail figures, lane-4 launch, dispatch entries, PCF
// layout, Gray count.
package tt_sched_ref_pkg;
  import km_pkg::*;

  localparam longint CYCLE_PS = 2000;  // clk_core 500 MHz
  localparam int WIRE_OVERHEAD = PREAMBLE_BYTES + 4;  // preamble, SFD and FCS
  localparam int MIN_PADDED = 60;  // destination through pad
  localparam int MIN_LINE_BYTES = 84;  // preamble, 60, FCS and IFG: the shortest frame's line time
  localparam longint PROJ_AGE_PS = 48000;  // added to the FIFO term of the projection
  localparam longint CUT_SLACK_PS = 64000;  // cut rule: start + len x 0.297 + tail + 64 ns

  // One dispatch-table entry as the host writes it; res_by, pre_by: the free-by times for
  // RESERVE and PREEMPT, ns from the entry's cycle start (past the cycle: the next one), -1 none
  typedef struct {
    int         offset_ns;
    int         vl;
    km_ttmode_e mode;
    longint     res_by_ns;
    longint     pre_by_ns;
    longint     cycle_ns;  // the cycle length they were computed for: selector 2 past it
  } disp_entry_t;

  function automatic longint byte_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return 800;
      KM_RATE_1G: return 8000;
      default: return 80000;
    endcase
  endfunction

  function automatic longint word_ps(km_rate_e rate);
    return 8 * byte_ps(rate);
  endfunction

  // the scheduler's own figures, rounded up: word time in 1/16 ns, byte time in 1/256 ns
  function automatic longint byte_hi_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return (205 * 1000 + 255) / 256;
      KM_RATE_1G: return 8000;
      default: return 80000;
    endcase
  endfunction

  function automatic longint word_hi_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return (103 * 1000 + 15) / 16;
      KM_RATE_1G: return 64000;
      default: return 640000;
    endcase
  endfunction

  // /S/ on lane 4 (10G) leaves 4 byte times after its word's edge; the MAC reports it and the
  // launch steps 3 ns earlier, if the report comes before that earlier time, else at the report
  // (units/sched.rst, launch). Line start of such a frame against dispatch: 0.2 ns plus the
  // part of the 3 ns the report came too late for.
  localparam longint LANE4_SOP_PS = 4 * 800;
  localparam longint LANE4_STEP_PS = 3000;

  function automatic longint lane4_missed_ps(longint report_ps, longint early_step_ps);
    longint late = report_ps - early_step_ps;
    return late < 0 ? 0 : late > LANE4_STEP_PS ? LANE4_STEP_PS : late;
  endfunction

  // a held head is due once projected start + margin >= dispatch (one word time + 40 ns)
  function automatic longint due_margin_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return 47000;
      KM_RATE_1G: return 104000;
      default: return 680000;
    endcase
  endfunction

  // lane pad: 8 byte times, for the MAC's 8-byte packing (added to the start and the fit)
  function automatic longint lane_pad_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return 7000;
      KM_RATE_1G: return 64000;
      default: return 640000;
    endcase
  endfunction

  // PCF span: a PCF's line time plus the lane pad; every guard comes forward by one per PCF
  // before it (units/sched.rst, decision)
  function automatic longint pcf_span_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return 75000;
      KM_RATE_1G: return 736000;
      default: return 7360000;
    endcase
  endfunction

  // abort tail: MAC output word, /E/ /T/ and IFG, 16 ns, lane pad; lo: without the pad
  function automatic longint abort_tail_ps(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return 52000;
      KM_RATE_1G: return 368000;
      default: return 3536000;
    endcase
  endfunction

  function automatic longint abort_tail_lo_ps(km_rate_e rate);
    return abort_tail_ps(rate) - lane_pad_ps(rate);
  endfunction

  // time a lower frame needs at least before a PREEMPT dispatch to be cut in time
  function automatic longint cut_need_ps(km_rate_e rate, int len);
    return (longint'(len) * 297) + abort_tail_ps(rate) + CUT_SLACK_PS;
  endfunction

  function automatic longint cut_need_lo_ps(km_rate_e rate, int len);
    return (longint'(len) * 297) + abort_tail_lo_ps(rate) + CUT_SLACK_PS;
  endfunction

  function automatic int wire_bytes(int len);
    return WIRE_OVERHEAD + ((len < MIN_PADDED) ? MIN_PADDED : len);
  endfunction

  // preamble through FCS on the line
  function automatic longint frame_ps(km_rate_e rate, int len);
    return longint'(wire_bytes(len)) * byte_ps(rate);
  endfunction

  function automatic longint ifg_ps(km_rate_e rate);
    return longint'(IFG_BYTES) * byte_ps(rate);
  endfunction

  // (8 + max(len, 60) + 4 + 12) x byte time, with the scheduler's rounding
  function automatic longint dur_hi_ps(km_rate_e rate, int len);
    return longint'(wire_bytes(len) + IFG_BYTES) * byte_hi_ps(rate);
  endfunction

  // Projection as the specification gives it: start = max(line_free, now + fill x word time +
  // path latency); a held frame starts at its dispatch time; free = start + frame + IFG.
  class line_proj;
    longint free_ps;

    function new();
      free_ps = 0;
    endfunction

    function longint start_of(longint now_ps, int fill, km_rate_e rate, int path_lat_ns);
      longint from_fifo;
      from_fifo = now_ps + longint'(fill) * word_ps(rate) + longint'(path_lat_ns) * 1000;
      return (free_ps > from_fifo) ? free_ps : from_fifo;
    endfunction

    function longint free_after(longint start_ps, km_rate_e rate, int len);
      return start_ps + frame_ps(rate, len) + ifg_ps(rate);
    endfunction
  endclass

  function automatic logic [1:0] free_by_sel(longint by_ns, longint cycle_ns);
    return by_ns < 0 ? 2'd0 : by_ns < cycle_ns ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [31:0] free_by_word(longint by_ns, longint cycle_ns);
    return by_ns < 0 ? 32'd0 : by_ns < cycle_ns ? 32'(by_ns) : 32'(by_ns - cycle_ns);
  endfunction

  function automatic logic [31:0] disp_w1(disp_entry_t e);
    return {
      10'd0,
      free_by_sel(e.pre_by_ns, e.cycle_ns),
      free_by_sel(e.res_by_ns, e.cycle_ns),
      2'(e.mode),
      16'(e.vl)
    };
  endfunction

  // H[k] = off[k] at an entry of the mode, else max(off[k], H[k+1] - d), the last entry against
  // H[0] + cycle; d = the longest TT frame (MFS, at least 64) + 28 bytes at the rate, in ns
  function automatic void free_by_fill(ref disp_entry_t t[$], input km_rate_e rate, int mfs,
                                       longint cycle_ns);
    longint d = ((longint'(mfs < 64 ? 64 : mfs) + 28) * byte_ps(rate) + 999) / 1000;
    for (int m = 0; m < 2; m++) begin
      km_ttmode_e mode = m == 0 ? KM_TTM_RESERVE : KM_TTM_PREEMPT;
      longint h[$];
      longint next = -1;
      foreach (t[k]) if (next < 0 && t[k].mode == mode) next = longint'(t[k].offset_ns) + cycle_ns;
      foreach (t[k]) h.push_back(-1);
      if (next >= 0)
        for (int pass = 0; pass < 2; pass++) begin
          for (int k = t.size() - 1; k >= 0; k--) begin
            longint later = k == t.size() - 1 ? next : h[k+1];
            longint off = longint'(t[k].offset_ns);
            h[k] = t[k].mode == mode ? off : (later - d > off ? later - d : off);
          end
          next = h[0] + cycle_ns;
        end
      foreach (t[k]) begin
        if (m == 0) t[k].res_by_ns = h[k];
        else t[k].pre_by_ns = h[k];
        t[k].cycle_ns = cycle_ns;
      end
    end
  endfunction

  // 60-byte PCF (destination through payload; the MAC appends the FCS), our layout
  function automatic void pcf_bytes(input km_regs_t regs, input km_pcf_fields_t f,
                                    output byte unsigned b[PCF_BYTES-4]);
    logic [47:0] dest;
    dest = {regs.ct_marker, regs.pcf_vl_id};
    foreach (b[i]) b[i] = 8'h00;
    for (int i = 0; i < 6; i++) begin
      b[i]   = dest[47-8*i-:8];
      b[6+i] = regs.station_mac[47-8*i-:8];
    end
    b[12] = ETH_PCF[15:8];
    b[13] = ETH_PCF[7:0];
    for (int i = 0; i < 4; i++) begin
      b[14+i] = f.ic[31-8*i-:8];
      b[18+i] = f.membership[31-8*i-:8];
    end
    b[22] = f.prio;
    b[23] = f.domain;
    b[24] = {4'd0, f.pcf_type};
    for (int i = 0; i < 8; i++) b[30+i] = f.tc[63-8*i-:8];
  endfunction

  function automatic int gray_to_bin(logic [LAUNCH_W-1:0] g);
    logic [LAUNCH_W-1:0] b;
    b[LAUNCH_W-1] = g[LAUNCH_W-1];
    for (int i = LAUNCH_W - 2; i >= 0; i--) b[i] = b[i+1] ^ g[i];
    return int'(b);
  endfunction

  function automatic string rate_name(km_rate_e rate);
    case (rate)
      KM_RATE_10G: return "10G";
      KM_RATE_1G: return "1G";
      default: return "100M";
    endcase
  endfunction
endpackage

// Event rules of the reaction point, outside the rate datapath. Given the up-to-date context
// of the event's QP, this decides whether the event is applied, which datapath operations it
// asks for, the new timers, epoch, generation and state, and which side effects follow.
module vg_evpipe_rules
  import vg_pkg::*;
#(
    parameter type cfg_ev_t = vg_cfg_ev_t,
    parameter type ctx_t = vg_rp_ctx_t,
    localparam int unsigned TAG_W = (GEN_W > EPOCH_W) ? GEN_W : EPOCH_W
) (
    // Event and its context
    input logic                        is_cnp_i,
    input logic                        is_cfg_i,
    input logic                        is_byte_i,
    input logic                        is_timer_i,
    input logic            [TAG_W-1:0] tag_i,
    input cfg_ev_t                     cfg_i,
    input ctx_t                        ctx_i,
    input vg_class_param_t             prm_i,
    input logic            [ US_W-1:0] now_us_i,

    // Outcome
    output vg_rp_op_t  op_o,
    output ctx_t       ctx_o,
    output logic       t_late_o,
    output logic       rc_set_changed_o,
    output logic       write_o,
    output logic       record_o,
    output logic       rate_if_changed_o,
    output logic       rate_create_o,
    output logic       rate_destroy_o,
    output logic       arm_nearest_o,
    output logic       arm_disarm_o,
    output logic       epoch_msg_o,
    output logic       qpctl_msg_o,
    output vg_status_e status_o,

    // Counts
    output logic st_cnp_ignored_o,
    output logic st_rate_cut_o,
    output logic st_timer_o,
    output logic st_byte_o,
    output logic st_not_created_o
);

  localparam logic [DL_W-1:0] DL_HALF = DL_W'(1) << (DL_W - 1);

  logic rp_active;
  logic [DL_W-1:0] now_dl;
  logic [DL_W-1:0] k_next;
  logic [DL_W-1:0] t_next;
  logic k_due;
  logic t_due;
  logic alpha_survives;
  logic timer_current;
  logic byte_current;

  // A deadline has passed when now is less than half the deadline range after it
  function automatic logic passed(input logic [DL_W-1:0] now, input logic [DL_W-1:0] deadline);
    return ((now - deadline) & DL_HALF) == '0;
  endfunction

  assign rp_active = prm_i.rp_en && (prm_i.mode == MODE_DCQCN);

  assign now_dl = now_us_i[DL_W-1:0];
  assign k_next = now_dl + DL_W'(prm_i.k_us);
  assign t_next = now_dl + DL_W'(prm_i.t_us);
  assign k_due = ctx_i.k_armed && passed(now_dl, ctx_i.k_deadline);
  assign t_due = ctx_i.t_armed && passed(now_dl, ctx_i.t_deadline);

  // A decay rounds up, so alpha only stays above zero from 2 LSB and with a gain below one
  assign alpha_survives = (ctx_i.alpha > ALPHA_W'(1)) && (prm_i.g_shift != '0);

  assign timer_current = ctx_i.created && (GEN_W'(tag_i) == ctx_i.gen);
  assign byte_current = ctx_i.created && (EPOCH_W'(tag_i) == ctx_i.epoch);

  always_comb begin
    op_o = '0;
    ctx_o = ctx_i;
    t_late_o = 1'b0;
    rc_set_changed_o = 1'b0;
    write_o = 1'b0;
    record_o = 1'b0;
    rate_if_changed_o = 1'b0;
    rate_create_o = 1'b0;
    rate_destroy_o = 1'b0;
    arm_nearest_o = 1'b0;
    arm_disarm_o = 1'b0;
    epoch_msg_o = 1'b0;
    qpctl_msg_o = 1'b0;
    status_o = ST_OK;
    st_cnp_ignored_o = 1'b0;
    st_rate_cut_o = 1'b0;
    st_timer_o = 1'b0;
    st_byte_o = 1'b0;
    st_not_created_o = 1'b0;

    // CNP
    if (is_cnp_i) begin
      if (!ctx_i.created) begin
        st_not_created_o = 1'b1;
      end else if (!rp_active) begin
        st_cnp_ignored_o = 1'b1;
      end else begin
        op_o.cnp = 1'b1;
        ctx_o.epoch = ctx_i.epoch + EPOCH_W'(1);
        ctx_o.k_armed = 1'b1;
        ctx_o.t_armed = 1'b1;
        ctx_o.k_deadline = k_next;
        ctx_o.t_deadline = t_next;
        write_o = 1'b1;
        record_o = 1'b1;
        rate_if_changed_o = 1'b1;
        arm_nearest_o = 1'b1;
        epoch_msg_o = 1'b1;
        st_rate_cut_o = 1'b1;
      end
    end

    // Timer
    // The wheel gave up the QP's node to send this event, so the node is always sent again,
    // as an arm or a disarm. Whether T stays armed after an increase is only known once the
    // datapath returns the new rate, so that decision is marked late here.
    // In a class that is not active a passed deadline still moves on, with no decay or
    // increase, so the timers act again within one interval after the class returns.
    if (is_timer_i && timer_current) begin
      write_o = 1'b1;
      record_o = 1'b1;
      arm_nearest_o = 1'b1;
      st_timer_o = 1'b1;
      if (k_due) begin
        ctx_o.k_deadline = k_next;
      end
      if (t_due) begin
        ctx_o.t_deadline = t_next;
      end
      if (rp_active) begin
        op_o.alpha_decay = k_due;
        op_o.inc_timer = t_due;
        rate_if_changed_o = 1'b1;
        t_late_o = t_due;
        if (k_due) begin
          ctx_o.k_armed = alpha_survives;
        end
      end
    end

    // Byte
    if (is_byte_i) begin
      st_byte_o = 1'b1;
    end
    if (is_byte_i && byte_current) begin
      write_o  = 1'b1;
      record_o = 1'b1;
      if (rp_active) begin
        op_o.inc_byte = 1'b1;
        rate_if_changed_o = 1'b1;
      end
    end

    // Config
    if (is_cfg_i) begin
      case (cfg_i.op)
        CFG_CREATE: begin
          if (ctx_i.created) begin
            status_o = ST_EXISTS;
          end else begin
            ctx_o.rc = prm_i.max_rate;
            ctx_o.rt = prm_i.max_rate;
            ctx_o.rc_frac = '0;
            ctx_o.rt_frac = '0;
            ctx_o.alpha = ALPHA_ONE;
            ctx_o.tstage = '0;
            ctx_o.bstage = '0;
            ctx_o.inc_flag = 1'b1;
            ctx_o.k_armed = 1'b0;
            ctx_o.t_armed = 1'b0;
            ctx_o.tc = cfg_i.tc;
            ctx_o.created = 1'b1;
            ctx_o.epoch = ctx_i.epoch + EPOCH_W'(1);
            write_o = 1'b1;
            record_o = 1'b1;
            rate_create_o = 1'b1;
            epoch_msg_o = 1'b1;
            qpctl_msg_o = 1'b1;
          end
        end
        CFG_DESTROY: begin
          if (!ctx_i.created) begin
            status_o = ST_MISSING;
          end else begin
            ctx_o.created = 1'b0;
            ctx_o.gen = ctx_i.gen + GEN_W'(1);
            ctx_o.k_armed = 1'b0;
            ctx_o.t_armed = 1'b0;
            write_o = 1'b1;
            record_o = 1'b1;
            rate_destroy_o = 1'b1;
            arm_disarm_o = 1'b1;
            epoch_msg_o = 1'b1;
            qpctl_msg_o = 1'b1;
          end
        end
        CFG_CTX_READ: begin
          if (!ctx_i.created) begin
            status_o = ST_MISSING;
          end else begin
            record_o = 1'b1;
          end
        end
        default: begin
          if (!ctx_i.created) begin
            status_o = ST_MISSING;
          end else begin
            ctx_o.rc = cfg_i.ctx.rc;
            ctx_o.rt = cfg_i.ctx.rt;
            ctx_o.rc_frac = cfg_i.ctx.rc_frac;
            ctx_o.rt_frac = cfg_i.ctx.rt_frac;
            ctx_o.alpha = cfg_i.ctx.alpha;
            ctx_o.tstage = cfg_i.ctx.tstage;
            ctx_o.bstage = cfg_i.ctx.bstage;
            rc_set_changed_o = (cfg_i.ctx.rc != ctx_i.rc);
            write_o = 1'b1;
            record_o = 1'b1;
            rate_if_changed_o = (prm_i.mode == MODE_DCQCN);
          end
        end
      endcase
    end
  end

  // Fields the rules do not read
  logic unused_inputs;
  assign unused_inputs = ^{
      prm_i.np_en,
      prm_i.hai_en,
      prm_i.tgt_clamp,
      prm_i.f_rounds,
      prm_i.b_bytes,
      prm_i.r_ai,
      prm_i.r_hai,
      prm_i.min_rate,
      prm_i.static_rate,
      prm_i.n_ns,
      prm_i.allowance_ns,
      prm_i.weight,
      now_us_i[US_W-1:DL_W],
      cfg_i.qpn,
      cfg_i.ctx.inc_flag,
      cfg_i.ctx.k_armed,
      cfg_i.ctx.t_armed,
      cfg_i.ctx.k_deadline,
      cfg_i.ctx.t_deadline,
      cfg_i.ctx.tc,
      cfg_i.ctx.created,
      cfg_i.ctx.gen,
      cfg_i.ctx.epoch
  };

endmodule

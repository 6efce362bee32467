module cw_core (
    clk,
    rst_n,
    cfg_boot_addr,
    cfg_debug_addr,
    cfg_hart_id,
    ctl_halt,
    ctl_flush,
    imem_req_valid,
    imem_req_addr,
    imem_req_ready,
    imem_rsp_valid,
    imem_rsp_data,
    imem_rsp_err,
    dmem_req_valid,
    dmem_req_addr,
    dmem_req_size,
    dmem_req_write,
    dmem_req_amo,
    dmem_req_wdata,
    dmem_req_ready,
    dmem_rsp_valid,
    dmem_rsp_rdata,
    dmem_rsp_err,
    dev_req_valid,
    dev_req_addr,
    dev_req_size,
    dev_req_write,
    dev_req_wdata,
    dev_req_priv,
    dev_rsp_valid,
    dev_rsp_rdata,
    dev_rsp_err,
    irq_ext,
    irq_timer,
    irq_soft,
    debug_req,
    mtime,
    replay_active,
    replay_event_valid,
    replay_event_step,
    replay_event_kind,
    replay_event_cause,
    replay_read_valid,
    replay_read_value,
    ckpt_req,
    ckpt_hold,
    ckpt_tap_valid,
    ckpt_tap_data,
    restore_valid,
    restore_index,
    restore_data,
    ret_valid,
    ret_pc,
    ret_insn,
    ret_step,
    ret_rd,
    ret_rd_we,
    ret_rd_data,
    ret_input_read,
    ret_trap_kind,
    ret_trap_cause,
    ret_trap_tval,
    sig_value,
    stat_priv,
    stat_debug_mode,
    stat_wfi,
    stat_idle
);

`include "cw_params.vh"
`include "cw_arch.vh"

  input wire clk;
  input wire rst_n;

  // configuration, static while the core runs
  input wire [CW_ADDR_W-1:0] cfg_boot_addr;
  input wire [CW_ADDR_W-1:0] cfg_debug_addr;
  input wire [CW_XLEN-1:0] cfg_hart_id;

  // hold: boot hold, rollback and safe state
  input wire ctl_halt;
  input wire ctl_flush;

  // instruction fetch, itcm only
  output wire imem_req_valid;
  output wire [CW_ADDR_W-1:0] imem_req_addr;
  input wire imem_req_ready;
  input wire imem_rsp_valid;
  input wire [CW_XLEN-1:0] imem_rsp_data;
  input wire imem_rsp_err;

  // data access to itcm and dtcm
  output wire dmem_req_valid;
  output wire [CW_ADDR_W-1:0] dmem_req_addr;
  output wire [CW_SIZE_W-1:0] dmem_req_size;
  output wire dmem_req_write;
  output wire [CW_AMO_OP_W-1:0] dmem_req_amo;
  output wire [CW_XLEN-1:0] dmem_req_wdata;
  input wire dmem_req_ready;
  input wire dmem_rsp_valid;
  input wire [CW_XLEN-1:0] dmem_rsp_rdata;
  input wire dmem_rsp_err;

  // device access through the commit gate
  output wire dev_req_valid;
  output wire [CW_ADDR_W-1:0] dev_req_addr;
  output wire [CW_SIZE_W-1:0] dev_req_size;
  output wire dev_req_write;
  output wire [CW_XLEN-1:0] dev_req_wdata;
  output wire dev_req_priv;
  input wire dev_rsp_valid;
  input wire [CW_XLEN-1:0] dev_rsp_rdata;
  input wire dev_rsp_err;

  // interrupts, debug request and time
  input wire irq_ext;
  input wire irq_timer;
  input wire irq_soft;
  input wire debug_req;
  input wire [CW_XLEN-1:0] mtime;

  // replay
  input wire replay_active;
  input wire replay_event_valid;
  input wire [CW_STEP_W-1:0] replay_event_step;
  input wire [CW_REPLAY_KIND_W-1:0] replay_event_kind;
  input wire [CW_CAUSE_W-1:0] replay_event_cause;
  input wire replay_read_valid;
  input wire [CW_XLEN-1:0] replay_read_value;

  // checkpoint freeze and state tap
  input wire ckpt_req;
  output wire ckpt_hold;
  output wire ckpt_tap_valid;
  output wire [CW_TAP_W-1:0] ckpt_tap_data;

  // restore
  input wire restore_valid;
  input wire [CW_ARCH_IDX_W-1:0] restore_index;
  input wire [CW_XLEN-1:0] restore_data;

  // retire port
  output wire ret_valid;
  output wire [CW_XLEN-1:0] ret_pc;
  output wire [CW_INSN_W-1:0] ret_insn;
  output wire [CW_STEP_W-1:0] ret_step;
  output wire [CW_REG_IDX_W-1:0] ret_rd;
  output wire ret_rd_we;
  output wire [CW_XLEN-1:0] ret_rd_data;
  output wire ret_input_read;
  output wire [CW_TRAP_KIND_W-1:0] ret_trap_kind;
  output wire [CW_CAUSE_W-1:0] ret_trap_cause;
  output wire [CW_XLEN-1:0] ret_trap_tval;

  // state signature and status
  output wire [CW_XLEN-1:0] sig_value;
  output wire [1:0] stat_priv;
  output wire stat_debug_mode;
  output wire stat_wfi;
  output wire stat_idle;

endmodule

package vgd_regs_pkg;
  import vgd_pkg::*;

  // field select, shared by the read and write decode
  typedef enum logic [5:0] {
    FIELD_NONE,
    FIELD_ID,
    FIELD_CAPS,
    FIELD_VERSION,
    FIELD_CTRL,
    FIELD_APERTURE_LO,
    FIELD_APERTURE_HI,
    FIELD_HBM_BASE_LO,
    FIELD_HBM_BASE_HI,
    FIELD_HBM_LIMIT_LO,
    FIELD_HBM_LIMIT_HI,
    FIELD_REPLAY_LIMIT,
    FIELD_PRG_CREDITS,
    FIELD_POWER_POLICY,
    FIELD_IRQ_STATUS_LO,
    FIELD_IRQ_STATUS_HI,
    FIELD_EVENT_STATUS,
    FIELD_STALE_CQE_COUNT,
    FIELD_DUP_CQE_COUNT,
    FIELD_REJECT_COUNT,
    FIELD_REPLAY_COUNT,
    FIELD_CONTAINED,
    FIELD_PRG_TIMEOUT,
    FIELD_TIMEOUT_COUNT,
    FIELD_PRG_TIMEOUT_COUNT,
    FIELD_RING_BASE_LO,
    FIELD_RING_BASE_HI,
    FIELD_RING_SIZE,
    FIELD_RING_PASID,
    FIELD_RING_WEIGHT,
    FIELD_RING_CREDIT,
    FIELD_RING_CTRL,
    FIELD_RING_HEAD,
    FIELD_RING_TAIL,
    FIELD_RING_STATUS,
    FIELD_DOORBELL,
    FIELD_DRIVE_CTRL,
    FIELD_DRIVE_REQUESTER,
    FIELD_DRIVE_SQ_DB_LO,
    FIELD_DRIVE_SQ_DB_HI,
    FIELD_DRIVE_CQ_DB_LO,
    FIELD_DRIVE_CQ_DB_HI,
    FIELD_DRIVE_ASQ_DB_LO,
    FIELD_DRIVE_ASQ_DB_HI,
    FIELD_DRIVE_ACQ_DB_LO,
    FIELD_DRIVE_ACQ_DB_HI,
    FIELD_DRIVE_QUEUE,
    FIELD_DRIVE_NS_COUNT,
    FIELD_DRIVE_FORMAT,
    FIELD_DRIVE_TIMEOUT,
    FIELD_MAILBOX_SQE,
    FIELD_MAILBOX_SUBMIT,
    FIELD_MAILBOX_STATUS,
    FIELD_MAILBOX_CQE
  } field_e;

  typedef struct packed {
    field_e field;
    logic [RING_W-1:0] ring;
    logic [DRIVE_W-1:0] drive;
    logic [3:0] word;
  } decode_t;

  function automatic decode_t decode(logic [LITE_ADDR_W-1:0] addr);
    decode_t result;
    logic [7:0] ring_offset;
    logic [7:0] drive_offset;
    result = '{field: FIELD_NONE, ring: addr[11:6], drive: addr[9:7], word: addr[5:2]};
    ring_offset = {2'b00, addr[5:0]};
    drive_offset = {1'b0, addr[6:0]};
    if (addr[1:0] == 2'b00) begin
      unique case (addr[15:12])
        4'h0: begin
          if (addr[11:8] == 4'h0) begin
            unique case (addr)
              REG_ID: result.field = FIELD_ID;
              REG_CAPS: result.field = FIELD_CAPS;
              REG_VERSION: result.field = FIELD_VERSION;
              REG_CTRL: result.field = FIELD_CTRL;
              REG_APERTURE_LO: result.field = FIELD_APERTURE_LO;
              REG_APERTURE_HI: result.field = FIELD_APERTURE_HI;
              REG_HBM_BASE_LO: result.field = FIELD_HBM_BASE_LO;
              REG_HBM_BASE_HI: result.field = FIELD_HBM_BASE_HI;
              REG_HBM_LIMIT_LO: result.field = FIELD_HBM_LIMIT_LO;
              REG_HBM_LIMIT_HI: result.field = FIELD_HBM_LIMIT_HI;
              REG_REPLAY_LIMIT: result.field = FIELD_REPLAY_LIMIT;
              REG_PRG_CREDITS: result.field = FIELD_PRG_CREDITS;
              REG_POWER_POLICY: result.field = FIELD_POWER_POLICY;
              REG_IRQ_STATUS_LO: result.field = FIELD_IRQ_STATUS_LO;
              REG_IRQ_STATUS_HI: result.field = FIELD_IRQ_STATUS_HI;
              REG_EVENT_STATUS: result.field = FIELD_EVENT_STATUS;
              REG_STALE_CQE_COUNT: result.field = FIELD_STALE_CQE_COUNT;
              REG_DUP_CQE_COUNT: result.field = FIELD_DUP_CQE_COUNT;
              REG_REJECT_COUNT: result.field = FIELD_REJECT_COUNT;
              REG_REPLAY_COUNT: result.field = FIELD_REPLAY_COUNT;
              REG_CONTAINED: result.field = FIELD_CONTAINED;
              REG_PRG_TIMEOUT: result.field = FIELD_PRG_TIMEOUT;
              REG_TIMEOUT_COUNT: result.field = FIELD_TIMEOUT_COUNT;
              REG_PRG_TIMEOUT_COUNT: result.field = FIELD_PRG_TIMEOUT_COUNT;
              default: result.field = FIELD_NONE;
            endcase
          end
        end
        4'h1: begin
          unique case (ring_offset)
            RING_BASE_LO: result.field = FIELD_RING_BASE_LO;
            RING_BASE_HI: result.field = FIELD_RING_BASE_HI;
            RING_SIZE: result.field = FIELD_RING_SIZE;
            RING_PASID: result.field = FIELD_RING_PASID;
            RING_WEIGHT: result.field = FIELD_RING_WEIGHT;
            RING_CREDIT: result.field = FIELD_RING_CREDIT;
            RING_CTRL: result.field = FIELD_RING_CTRL;
            RING_HEAD: result.field = FIELD_RING_HEAD;
            RING_TAIL: result.field = FIELD_RING_TAIL;
            RING_STATUS: result.field = FIELD_RING_STATUS;
            default: result.field = FIELD_NONE;
          endcase
        end
        4'h2: begin
          result.ring = addr[7:2];
          if (addr[11:8] == 4'h0) result.field = FIELD_DOORBELL;
        end
        4'h3: begin
          if (addr[11:10] == 2'b00) begin
            unique case (drive_offset)
              DRIVE_CTRL: result.field = FIELD_DRIVE_CTRL;
              DRIVE_REQUESTER: result.field = FIELD_DRIVE_REQUESTER;
              DRIVE_SQ_DB_LO: result.field = FIELD_DRIVE_SQ_DB_LO;
              DRIVE_SQ_DB_HI: result.field = FIELD_DRIVE_SQ_DB_HI;
              DRIVE_CQ_DB_LO: result.field = FIELD_DRIVE_CQ_DB_LO;
              DRIVE_CQ_DB_HI: result.field = FIELD_DRIVE_CQ_DB_HI;
              DRIVE_ASQ_DB_LO: result.field = FIELD_DRIVE_ASQ_DB_LO;
              DRIVE_ASQ_DB_HI: result.field = FIELD_DRIVE_ASQ_DB_HI;
              DRIVE_ACQ_DB_LO: result.field = FIELD_DRIVE_ACQ_DB_LO;
              DRIVE_ACQ_DB_HI: result.field = FIELD_DRIVE_ACQ_DB_HI;
              DRIVE_QUEUE: result.field = FIELD_DRIVE_QUEUE;
              DRIVE_NS_COUNT: result.field = FIELD_DRIVE_NS_COUNT;
              DRIVE_FORMAT: result.field = FIELD_DRIVE_FORMAT;
              DRIVE_TIMEOUT: result.field = FIELD_DRIVE_TIMEOUT;
              default: result.field = FIELD_NONE;
            endcase
          end
        end
        4'h4: begin
          if (addr[11:10] == 2'b00) begin
            if (drive_offset < MAILBOX_SUBMIT) result.field = FIELD_MAILBOX_SQE;
            else if (drive_offset == MAILBOX_SUBMIT) result.field = FIELD_MAILBOX_SUBMIT;
            else if (drive_offset == MAILBOX_STATUS) result.field = FIELD_MAILBOX_STATUS;
            else if (drive_offset[6:4] == MAILBOX_CQE[6:4]) result.field = FIELD_MAILBOX_CQE;
          end
        end
        default: result.field = FIELD_NONE;
      endcase
    end
    return result;
  endfunction
endpackage

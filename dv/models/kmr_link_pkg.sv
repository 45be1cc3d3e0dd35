`include "kmr_defs.vh"

package kmr_link_pkg;

  import "DPI-C" pure function int unsigned kmr_phy_crc32(
    input bit [`KMR_FLIT_CRC_DATA_W-1:0] data
  );

  typedef bit [`KMR_FLIT_W-1:0] flit_t;
  typedef bit [`KMR_LMSG_W-1:0] lmsg_t;
  typedef bit [`KMR_LDAT_HDR_W-1:0] ldat_hdr_t;
  typedef bit [`KMR_BEAT_W-1:0] beat_t;

  localparam int VCS = `KMR_VCS;
  localparam int VC_REQ = 0;
  localparam int VC_SNP = 1;
  localparam int VC_RSP = 2;
  localparam int VC_DAT = 3;

  // slot payload bits between the valid bit and the message
  localparam int SLOT_SPARE_LO = `KMR_LMSG_W;
  localparam int SLOT_SPARE_HI = `KMR_SLOT_VALID - 1;
  localparam int CTRL_USED_W = `KMR_CTRL_SLOTS * `KMR_SLOT_W;
  localparam int PAYLOAD_HI = 427;
  localparam int DATA_BEAT_HI = 425;
  localparam int NAK_SEQ_W = `KMR_SEQ_W;

  function automatic int vc_credits(int vc);
    case (vc)
      VC_REQ:  return `KMR_LINK_REQ_CREDITS;
      VC_SNP:  return `KMR_LINK_SNP_CREDITS;
      VC_RSP:  return `KMR_LINK_RSP_CREDITS;
      default: return `KMR_LINK_DAT_CREDITS;
    endcase
  endfunction

  function automatic string vc_name(int vc);
    case (vc)
      VC_REQ:  return "REQ";
      VC_SNP:  return "SNP";
      VC_RSP:  return "RSP";
      default: return "DAT";
    endcase
  endfunction

  // virtual channel of a link opcode, -1 for an unused opcode
  function automatic int op_vc(bit [`KMR_LOP_W-1:0] op);
    case (op)
      `KMR_LOP_RD_SHARED, `KMR_LOP_RD_UNIQUE, `KMR_LOP_WRITE_BACK, `KMR_LOP_EVICT: return VC_REQ;
      `KMR_LOP_SNP_SHARED, `KMR_LOP_SNP_UNIQUE, `KMR_LOP_SNP_INV: return VC_SNP;
      `KMR_LOP_COMP, `KMR_LOP_WB_GO, `KMR_LOP_COMP_ACK, `KMR_LOP_SNP_RESP: return VC_RSP;
      `KMR_LOP_DATA, `KMR_LOP_SNP_RESP_DATA, `KMR_LOP_WB_DATA: return VC_DAT;
      default: return -1;
    endcase
  endfunction

  // crc over bytes 0..59, byte i = bits 8i+7..8i
  function automatic bit [31:0] flit_crc(flit_t flit);
    return kmr_phy_crc32(flit[`KMR_FLIT_CRC_DATA_W-1:0]);
  endfunction

  function automatic bit flit_crc_good(flit_t flit);
    return flit_crc(flit) == flit[`KMR_FLIT_CRC];
  endfunction

  function automatic flit_t flit_seal(flit_t flit);
    flit[`KMR_FLIT_CRC] = flit_crc(flit);
    return flit;
  endfunction

  function automatic bit [`KMR_FLIT_TYPE_W-1:0] flit_type(flit_t flit);
    return flit[`KMR_FLIT_TYPE];
  endfunction

  function automatic bit flit_sequenced(flit_t flit);
    return flit[`KMR_FLIT_TYPE] == `KMR_FLIT_CTRL || flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA;
  endfunction

  // flits that carry acknowledgement and credits after initialization
  function automatic bit flit_carries_state(flit_t flit);
    return flit_sequenced(flit) || flit[`KMR_FLIT_TYPE] == `KMR_FLIT_IDLE ||
        flit[`KMR_FLIT_TYPE] == `KMR_FLIT_NAK;
  endfunction

  function automatic string type_name(bit [`KMR_FLIT_TYPE_W-1:0] kind);
    case (kind)
      `KMR_FLIT_IDLE:     return "IDLE";
      `KMR_FLIT_CTRL:     return "CTRL";
      `KMR_FLIT_DATA:     return "DATA";
      `KMR_FLIT_NAK:      return "NAK";
      `KMR_FLIT_INIT:     return "INIT";
      `KMR_FLIT_INIT_ACK: return "INIT_ACK";
      default:            return $sformatf("TYPE%0d", kind);
    endcase
  endfunction

  function automatic bit [`KMR_SLOT_W-1:0] flit_slot(flit_t flit, int slot);
    return flit[slot*`KMR_SLOT_W+:`KMR_SLOT_W];
  endfunction

  function automatic int flit_slots(flit_t flit);
    if (flit[`KMR_FLIT_TYPE] == `KMR_FLIT_CTRL) return `KMR_CTRL_SLOTS;
    if (flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA) return `KMR_DATA_SLOTS;
    return 0;
  endfunction

  function automatic ldat_hdr_t flit_dat_hdr(flit_t flit);
    return flit[`KMR_DFLIT_HDR];
  endfunction

  function automatic beat_t flit_dat_beat(flit_t flit);
    return flit[`KMR_DFLIT_BEAT];
  endfunction

  // messages of one virtual channel in a sequenced flit, -1 for a slot with an unused opcode
  function automatic int flit_vc_count(flit_t flit, int vc);
    bit [`KMR_SLOT_W-1:0] slot;
    int count = 0;
    for (int i = 0; i < flit_slots(flit); i++) begin
      slot = flit_slot(flit, i);
      if (slot[`KMR_SLOT_VALID]) begin
        if (op_vc(slot[`KMR_LMSG_OP]) < 0) return -1;
        if (op_vc(slot[`KMR_LMSG_OP]) == vc) count++;
      end
    end
    if (flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA && vc == VC_DAT) count++;
    return count;
  endfunction

  // rule breaks in the payload of a flit, empty when it is well formed
  function automatic string flit_format_error(flit_t flit);
    bit [`KMR_SLOT_W-1:0] slot;
    bit [`KMR_FLIT_TYPE_W-1:0] kind = flit[`KMR_FLIT_TYPE];
    ldat_hdr_t header;
    case (kind)
      `KMR_FLIT_IDLE: begin
        if (flit[`KMR_FLIT_PAYLOAD] != '0) return "IDLE payload not zero";
      end
      `KMR_FLIT_NAK: begin
        if (flit[PAYLOAD_HI:NAK_SEQ_W] != '0) return "NAK payload above the sequence not zero";
      end
      `KMR_FLIT_CTRL, `KMR_FLIT_DATA: begin
        for (int i = 0; i < flit_slots(flit); i++) begin
          slot = flit_slot(flit, i);
          if (!slot[`KMR_SLOT_VALID] && slot != '0) return $sformatf("empty slot %0d not zero", i);
          if (slot[`KMR_SLOT_VALID] && slot[SLOT_SPARE_HI:SLOT_SPARE_LO] != '0)
            return $sformatf("slot %0d spare bits not zero", i);
          if (slot[`KMR_SLOT_VALID] && op_vc(slot[`KMR_LMSG_OP]) < 0)
            return $sformatf("slot %0d opcode %0d unused", i, slot[`KMR_LMSG_OP]);
          if (slot[`KMR_SLOT_VALID] && op_vc(slot[`KMR_LMSG_OP]) == VC_DAT)
            return $sformatf("slot %0d carries data opcode %0d", i, slot[`KMR_LMSG_OP]);
        end
        if (kind == `KMR_FLIT_CTRL && flit[PAYLOAD_HI:CTRL_USED_W] != '0)
          return "CTRL payload above the slots not zero";
        if (kind == `KMR_FLIT_DATA) begin
          if (flit[PAYLOAD_HI:DATA_BEAT_HI+1] != '0)
            return "DATA payload above the beat not zero";
          header = flit[`KMR_DFLIT_HDR];
          if (op_vc(header[`KMR_LDAT_OP]) != VC_DAT)
            return $sformatf("DATA header opcode %0d", header[`KMR_LDAT_OP]);
        end
      end
      `KMR_FLIT_INIT, `KMR_FLIT_INIT_ACK: ;
      default: return $sformatf("unknown flit type %0d", kind);
    endcase
    return "";
  endfunction

  function automatic string flit_text(flit_t flit);
    return $sformatf(
        "%s seq %0d ack %0d credits %0d/%0d/%0d/%0d payload %h crc %h",
        type_name(flit[`KMR_FLIT_TYPE]),
        flit[`KMR_FLIT_SEQ],
        flit[`KMR_FLIT_ACK],
        flit[`KMR_FLIT_CREDIT_REQ],
        flit[`KMR_FLIT_CREDIT_SNP],
        flit[`KMR_FLIT_CREDIT_RSP],
        flit[`KMR_FLIT_CREDIT_DAT],
        flit[`KMR_FLIT_PAYLOAD],
        flit[`KMR_FLIT_CRC]
    );
  endfunction

endpackage

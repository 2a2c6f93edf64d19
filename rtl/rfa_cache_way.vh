// Way record and update records of the tag stage, included in the module body.

// WAY STATES
localparam [STATE_W-1:0] WS_INV = 3'd0;
localparam [STATE_W-1:0] WS_PEND = 3'd1;
localparam [STATE_W-1:0] WS_VALID = 3'd2;
localparam [STATE_W-1:0] WS_HELD = 3'd3;
localparam [STATE_W-1:0] WS_SNOOPED = 3'd4;
localparam [STATE_W-1:0] WS_REACQ = 3'd5;

// WAY RECORD
localparam integer REC_STATE = 0;
localparam integer REC_CHAIN = REC_STATE + STATE_W;
localparam integer REC_FILL = REC_CHAIN + 1;
localparam integer REC_SCRUB = REC_FILL + 1;
localparam integer REC_DIRTY = REC_SCRUB + 1;
localparam integer REC_VICTIM_DIRTY = REC_DIRTY + 1;
localparam integer REC_RDO_DUE = REC_VICTIM_DIRTY + 1;
localparam integer REC_POISON = REC_RDO_DUE + 1;
localparam integer REC_YIELD = REC_POISON + 1;
localparam integer REC_SNP_WAIT = REC_YIELD + 1;
localparam integer REC_W = REC_SNP_WAIT + 1;

// UPDATE RECORDS, IN THE ORDER THEY ARE APPLIED
localparam integer UPD_CHAIN_END = 0;
localparam integer UPD_WRITE = 1;
localparam integer UPD_WRITE1 = 2;
localparam integer UPD_SCRUB_SET = 3;
localparam integer UPD_SCRUB_CLEAR = 4;
localparam integer UPD_RDO_ACCEPT = 5;
localparam integer UPD_RDO_READ = 6;
localparam integer UPD_YIELD = 7;
localparam integer UPD_FILL = 8;
localparam integer NUM_UPD = `RFA_TAG_UPD_NUM;

// UPDATE DATA BITS
localparam integer UD_WRITE_DIRTY = 0;
localparam integer UD_WRITE_POISON = 1;
localparam integer UD_WRITE1_POISON = 2;
localparam integer UD_SCRUB_POISON = 3;
localparam integer UD_READ_YIELD = 4;
localparam integer UPD_DATA_W = `RFA_TAG_UPD_DATA_W;

// Update records that name one way
function automatic [NUM_UPD-1:0] way_hits;
  input [NUM_UPD-1:0] valid;
  input [NUM_UPD*INDEX_W-1:0] indices;
  input [INDEX_W-1:0] way_index;
  integer upd;
  begin
    for (upd = 0; upd < NUM_UPD; upd = upd + 1) begin
      way_hits[upd] = valid[upd] && (indices[upd*INDEX_W+:INDEX_W] == way_index);
    end
  end
endfunction

// Update records applied to one way, in record order
function automatic [REC_W-1:0] way_update;
  input [REC_W-1:0] current;
  input [NUM_UPD-1:0] hits;
  input [UPD_DATA_W-1:0] data;
  begin
    way_update = current;
    if (hits[UPD_CHAIN_END]) begin
      way_update[REC_CHAIN] = 1'b0;
    end
    // Only an atomic write with status OK makes the line dirty. A corrected rewrite or a
    // poison mark leaves the home node's copy the newest one.
    if (hits[UPD_WRITE]) begin
      way_update[REC_DIRTY]  = way_update[REC_DIRTY] || data[UD_WRITE_DIRTY];
      way_update[REC_POISON] = way_update[REC_POISON] || data[UD_WRITE_POISON];
    end
    if (hits[UPD_WRITE1]) begin
      way_update[REC_DIRTY]  = way_update[REC_DIRTY] || data[UD_WRITE_DIRTY];
      way_update[REC_POISON] = way_update[REC_POISON] || data[UD_WRITE1_POISON];
    end
    if (hits[UPD_SCRUB_SET]) begin
      way_update[REC_SCRUB] = 1'b1;
    end
    if (hits[UPD_SCRUB_CLEAR]) begin
      way_update[REC_SCRUB] = 1'b0;
      if (data[UD_SCRUB_POISON]) begin
        way_update[REC_POISON] = 1'b1;
      end
    end
    if (hits[UPD_RDO_ACCEPT]) begin
      if (current[REC_STATE+:STATE_W] == WS_PEND) begin
        way_update[REC_RDO_DUE] = 1'b0;
      end else begin
        way_update[REC_STATE+:STATE_W] = WS_SNOOPED;
      end
    end
    if (hits[UPD_RDO_READ]) begin
      if (data[UD_READ_YIELD]) begin
        way_update[REC_STATE+:STATE_W] = WS_INV;
        way_update[REC_CHAIN] = 1'b0;
      end else begin
        way_update[REC_STATE+:STATE_W] = way_update[REC_CHAIN] ? WS_REACQ : WS_INV;
      end
      way_update[REC_DIRTY] = 1'b0;
      way_update[REC_YIELD] = 1'b0;
    end
    if (hits[UPD_YIELD]) begin
      way_update[REC_STATE+:STATE_W] = WS_HELD;
      way_update[REC_YIELD] = 1'b1;
    end
    // A snoop that met the acquire keeps the filled line HELD, so that the way cannot be
    // picked as a victim after the hold budget runs out and before the read-out.
    if (hits[UPD_FILL]) begin
      way_update[REC_STATE+:STATE_W] = current[REC_SNP_WAIT] ? WS_HELD : WS_VALID;
      way_update[REC_FILL] = 1'b0;
      way_update[REC_SNP_WAIT] = 1'b0;
    end
  end
endfunction

function automatic pinned_of;
  input [REC_W-1:0] current;
  begin
    pinned_of = current[REC_CHAIN] || current[REC_FILL] || current[REC_SCRUB]
                || (current[REC_STATE+:STATE_W] == WS_SNOOPED);
  end
endfunction

// VALID with nothing that keeps a snoop from taking the line at once
function automatic idle_of;
  input [REC_W-1:0] current;
  begin
    idle_of = (current[REC_STATE+:STATE_W] == WS_VALID) && !current[REC_CHAIN]
              && !current[REC_SCRUB] && !current[REC_YIELD];
  end
endfunction

// LOWEST WAY OF A MASK
// An empty mask gives way NUM_WAY-2, which no caller uses.
function automatic [WAY_W-1:0] lowest;
  input [NUM_WAY-1:0] mask;
  localparam integer LAST_WAY = NUM_WAY - 1;
  localparam integer NO_MATCH_WAY = NUM_WAY - 2;
  integer fw;
  begin
    lowest = NO_MATCH_WAY[WAY_W-1:0];
    if (mask != {NUM_WAY{1'b0}}) begin
      lowest = LAST_WAY[WAY_W-1:0];
    end
    for (fw = NUM_WAY - 2; fw >= 0; fw = fw - 1) begin
      if (mask[fw]) begin
        lowest = fw[WAY_W-1:0];
      end
    end
  end
endfunction

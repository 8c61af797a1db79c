// Packet checks on the stream as it is accepted

localparam int unsigned PKT_SYMBOL = 4;
localparam int unsigned PKT_STATUS = 5;
localparam int unsigned PKT_EVENT = 6;

typedef struct {
  int unsigned from_state;
  int unsigned to_state;
  int unsigned cause;
  longint unsigned cycle;
} seen_event_t;

longint unsigned packets_seen = 0;
longint unsigned packets_of[int unsigned];
seen_event_t events_seen[$];

int unsigned beat_index = 0;
int unsigned packet_beats = 0;
int unsigned packet_type = 0;
logic [63:0] packet_header = '0;
logic [63:0] event_beat = '0;
bit family_seen[2];
int unsigned family_next[2];

function automatic int unsigned family_of(input int unsigned kind);
  return (kind == PKT_SYMBOL) ? 0 : 1;
endfunction

function automatic void monitor_reset();
  beat_index = 0;
  family_seen[0] = 1'b0;
  family_seen[1] = 1'b0;
endfunction

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    monitor_reset();
  end else if (tvalid === 1'b1 && tready === 1'b1) begin
    if (beat_index == 0) begin
      int unsigned number;
      int unsigned family;
      packet_header = tdata;
      packet_type = int'(tdata[63:60]);
      packet_beats = int'(tdata[59:50]);
      number = int'(tdata[49:34]);
      checks++;
      if (packet_type != PKT_SYMBOL && packet_type != PKT_STATUS && packet_type != PKT_EVENT)
        fail($sformatf("packet type %0d in header %h", packet_type, tdata));
      else if (packet_type == PKT_STATUS && packet_beats != 6)
        fail($sformatf("status packet of %0d beats", packet_beats));
      else if (packet_type == PKT_EVENT && packet_beats != 3)
        fail($sformatf("event packet of %0d beats", packet_beats));
      else if (packet_type == PKT_SYMBOL && (packet_beats < 4 || packet_beats > 259))
        fail($sformatf("symbol packet of %0d beats", packet_beats));
      family = family_of(packet_type);
      if (family_seen[family] && number != family_next[family])
        fail($sformatf("type %0d sequence %0d, expected %0d", packet_type, number,
                       family_next[family]));
      if (!family_seen[family] && number != 0)
        fail($sformatf("type %0d first sequence %0d after reset", packet_type, number));
      family_seen[family] = 1'b1;
      family_next[family] = (number + 1) % 65536;
    end
    if (packet_type == PKT_EVENT && beat_index == 2) event_beat = tdata;
    if (tlast !== (beat_index + 1 == packet_beats)) begin
      fail($sformatf("tlast %0b on beat %0d of a %0d-beat packet", tlast, beat_index, packet_beats));
    end
    if (tlast === 1'b1) begin
      packets_seen++;
      if (packets_of.exists(packet_type)) packets_of[packet_type]++;
      else packets_of[packet_type] = 1;
      if (packet_type == PKT_EVENT)
        events_seen.push_back('{
            int'(event_beat[5:3]), int'(event_beat[2:0]), int'(event_beat[11:8]), cycle});
      beat_index = 0;
    end else begin
      beat_index++;
    end
  end
end

function automatic longint unsigned packets_of_type(input int unsigned kind);
  return packets_of.exists(kind) ? packets_of[kind] : 0;
endfunction

function automatic void monitor_final();
  if (beat_index != 0) observe($sformatf("stream ended on beat %0d of a packet", beat_index));
endfunction

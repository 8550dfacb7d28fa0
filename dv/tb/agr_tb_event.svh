typedef struct {
  agr_event_kind_e kind;
  logic [PortWidth-1:0] port;
  logic [EpochWidth-1:0] epoch;
  logic [6:0] info;
  logic [4:0] source;
  agr_route_word_t header;
  logic [31:0] time_stamp;
} agr_tb_event_t;

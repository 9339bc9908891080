package dcf_gc_pkg;
  import dcf_pkg::*;

  // a bitmap word holds the slots of 8 dies
  localparam int WORD_DIES = 8;
  localparam int WORD_DIE_W = 3;
  localparam int PAGE_WORDS = MAX_DIES / WORD_DIES;
  localparam int PAGE_WORD_W = 3;
  localparam int DIE_MASK_W = MAX_PLANES * SLOTS_PER_PAGE;

  // member planes of a victim
  localparam int MEMBER_W = 9;

  // what a victim slot read asks for next
  typedef enum logic [1:0] {
    MOVE_RELOCATE = 2'd0,
    MOVE_ORPHAN   = 2'd1,
    MOVE_LOST     = 2'd2
  } move_kind_e;

  typedef struct packed {
    move_kind_e             kind;
    ppa_t                   victim;
    logic [MAP_INDEX_W-1:0] lba;
    logic [HANDLE_W-1:0]    handle;
  } move_t;

  // pages of one die waiting for their reads, one slot mask per plane
  typedef struct packed {
    logic [PAGE_W-1:0]     page;
    logic [DIE_MASK_W-1:0] masks;
  } die_page_t;

  // the context index of a victim read names its plane and page
  typedef struct packed {
    logic [PLANE_W-1:0] plane;
    logic [PAGE_W-1:0]  page;
  } read_index_t;

endpackage

// Operation encoding shared by the dr_solve sequencer and datapath
package dr_solve_pkg;
  import dr_pkg::*;

  // Addresses are sized for DR_COEFF_MAX, and a smaller solver leaves the top
  // bits at zero
  localparam int unsigned DR_SOLVE_MAT_ADDR_W = 2 * DR_COEFF_W;
  localparam int unsigned DR_SOLVE_ACC_ADDR_W = DR_COEFF_W + 1;

  typedef logic [DR_SOLVE_MAT_ADDR_W-1:0] dr_solve_mat_addr_t;
  typedef logic [DR_SOLVE_ACC_ADDR_W-1:0] dr_solve_acc_addr_t;

  typedef enum logic [2:0] {
    A_ZERO,
    A_MAT,
    A_ACC,
    A_RHO,
    A_FLOOR,
    A_LAMBDA,
    A_INV
  } dr_solve_a_source_e;

  typedef enum logic [2:0] {
    B_ONE,
    B_MAT,
    B_HELD,
    B_RESULT,
    B_RECIPROCAL,
    B_INV
  } dr_solve_b_source_e;

  typedef enum logic [1:0] {
    C_ZERO,
    C_MAT,
    C_ACC
  } dr_solve_c_source_e;

  typedef enum logic [1:0] {
    DEST_NONE,
    DEST_ACC,
    DEST_MAT
  } dr_solve_dest_e;

  typedef enum logic [2:0] {
    KEEP_NONE,
    KEEP_RESULT,
    KEEP_LAMBDA,
    KEEP_FLOOR,
    KEEP_HELD
  } dr_solve_keep_e;

  typedef struct packed {
    dr_solve_a_source_e a_source;
    dr_solve_b_source_e b_source;
    dr_solve_c_source_e c_source;
    logic               conj_a;
    logic               conj_b;
    logic               negate;
    logic               hold_b;
    dr_solve_dest_e     dest;
    dr_solve_keep_e     keep;
    dr_solve_mat_addr_t mat_addr;
    dr_solve_acc_addr_t acc_addr;
  } dr_solve_op_t;

endpackage

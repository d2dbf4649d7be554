// Cluster list helpers over the packed parameter vectors

// Every module includes the whole set and uses a few of its constants and
// function arguments, so unused names here are expected.
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL

localparam integer CL_SHAPE_W = 2;
localparam integer CL_MEMS_W = 5;
localparam integer CL_STAGES_W = 32;

function integer wm_cl_shape;
  input [MAX_CLUSTERS*CL_SHAPE_W-1:0] shapes;
  input integer cluster;
  begin
    wm_cl_shape = {{(32 - CL_SHAPE_W) {1'b0}}, shapes[cluster*CL_SHAPE_W+:CL_SHAPE_W]};
  end
endfunction

function integer wm_cl_mems;
  input [MAX_CLUSTERS*CL_MEMS_W-1:0] mems;
  input integer cluster;
  begin
    wm_cl_mems = {{(32 - CL_MEMS_W) {1'b0}}, mems[cluster*CL_MEMS_W+:CL_MEMS_W]};
  end
endfunction

// Largest stage count in one cluster's stage field
function integer wm_cl_field_max_stage;
  input [CL_STAGES_W-1:0] stages;
  input integer mems;
  integer mem_index;
  begin
    wm_cl_field_max_stage = 1;
    for (mem_index = 0; mem_index < MAX_MEMS; mem_index = mem_index + 1)
    if (mem_index < mems && {30'd0, stages[mem_index*2+:2]} + 1 > wm_cl_field_max_stage)
      wm_cl_field_max_stage = {30'd0, stages[mem_index*2+:2]} + 1;
  end
endfunction

// Largest stage count of a cluster
function integer wm_cl_max_stage;
  input [MAX_CLUSTERS*CL_STAGES_W-1:0] stages;
  input [MAX_CLUSTERS*CL_MEMS_W-1:0] mems;
  input integer cluster;
  begin
    wm_cl_max_stage =
        wm_cl_field_max_stage(stages[cluster*CL_STAGES_W+:CL_STAGES_W], wm_cl_mems(mems, cluster));
  end
endfunction

// Global index of a cluster's first memory
function integer wm_cl_first;
  input [MAX_CLUSTERS*CL_MEMS_W-1:0] mems;
  input integer cluster;
  integer cluster_index;
  begin
    wm_cl_first = 0;
    for (cluster_index = 0; cluster_index < MAX_CLUSTERS; cluster_index = cluster_index + 1)
    if (cluster_index < cluster) wm_cl_first = wm_cl_first + wm_cl_mems(mems, cluster_index);
  end
endfunction

// Memories of one shape in clusters below a cluster
function integer wm_cl_shape_first;
  input [MAX_CLUSTERS*CL_SHAPE_W-1:0] shapes;
  input [MAX_CLUSTERS*CL_MEMS_W-1:0] mems;
  input integer num_clusters;
  input integer shape;
  input integer cluster;
  integer cluster_index;
  begin
    wm_cl_shape_first = 0;
    for (cluster_index = 0; cluster_index < MAX_CLUSTERS; cluster_index = cluster_index + 1)
    if (cluster_index < cluster && cluster_index < num_clusters && wm_cl_shape(
            shapes, cluster_index
        ) == shape)
      wm_cl_shape_first = wm_cl_shape_first + wm_cl_mems(mems, cluster_index);
  end
endfunction

// Memories of one shape in the build
function integer wm_cl_shape_count;
  input [MAX_CLUSTERS*CL_SHAPE_W-1:0] shapes;
  input [MAX_CLUSTERS*CL_MEMS_W-1:0] mems;
  input integer num_clusters;
  input integer shape;
  begin
    wm_cl_shape_count = wm_cl_shape_first(shapes, mems, num_clusters, shape, MAX_CLUSTERS);
  end
endfunction

// Memories in the build
function integer wm_cl_total;
  input [MAX_CLUSTERS*CL_MEMS_W-1:0] mems;
  input integer num_clusters;
  begin
    wm_cl_total = wm_cl_first(mems, num_clusters);
  end
endfunction

// Memory port bundles between the core and a cluster, in bits per memory. A bundle
// concatenates the cluster's slices of the shape's port vectors, the first port of the
// top level's list in the lowest bits.
function integer wm_cl_func_in_w;
  input integer shape;
  begin
    case (shape)
      SHAPE_S72:  wm_cl_func_in_w = 2 + S72_AW + S72_FDW;
      SHAPE_T128: wm_cl_func_in_w = 2 + 2 * T128_AW + T128_DW;
      SHAPE_R32:  wm_cl_func_in_w = 1 + R32_AW;
      default:    wm_cl_func_in_w = 2 + S32_AW + S32_DW;
    endcase
  end
endfunction

function integer wm_cl_func_out_w;
  input integer shape;
  begin
    case (shape)
      SHAPE_S72:  wm_cl_func_out_w = S72_FDW + 2;
      SHAPE_T128: wm_cl_func_out_w = T128_DW;
      SHAPE_R32:  wm_cl_func_out_w = R32_DW;
      default:    wm_cl_func_out_w = S32_DW;
    endcase
  end
endfunction

function integer wm_cl_macro_out_w;
  input integer shape;
  begin
    case (shape)
      SHAPE_S72:  wm_cl_macro_out_w = 3 + S72_AW + S72_DW;
      SHAPE_T128: wm_cl_macro_out_w = 4 + 2 * T128_AW + T128_DW;
      SHAPE_R32:  wm_cl_macro_out_w = 2 + R32_AW;
      default:    wm_cl_macro_out_w = 3 + S32_AW + S32_DW;
    endcase
  end
endfunction

// Repair ports, 1 for a shape without spares
function integer wm_cl_repair_w;
  input integer shape;
  begin
    case (shape)
      SHAPE_S72:
      wm_cl_repair_w = S72_SPARE_ROWS * (1 + S72_ROW_W) + S72_SPARE_COLS * (1 + IO_IDX_W);
      SHAPE_T128:
      wm_cl_repair_w = T128_SPARE_ROWS * (1 + T128_ROW_W) + T128_SPARE_COLS * (1 + IO_IDX_W);
      default: wm_cl_repair_w = 1;
    endcase
  end
endfunction

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNUSEDPARAM

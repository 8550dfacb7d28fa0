// node indices run x first, then y, then z, as in the reference model
class agr_tb_torus;

  int unsigned size[3];
  int unsigned count;
  agr_node_t dim_last;

  function new(int unsigned size_x, int unsigned size_y, int unsigned size_z);
    size = '{size_x, size_y, size_z};
    count = size_x * size_y * size_z;
    dim_last = '0;
    dim_last.x = CoordWidth'(size_x - 1);
    dim_last.y = CoordWidth'(size_y - 1);
    dim_last.z = CoordWidth'(size_z - 1);
  endfunction

  function agr_node_t coord(int unsigned index);
    agr_node_t node = '0;
    node.x = CoordWidth'(index % size[0]);
    node.y = CoordWidth'((index / size[0]) % size[1]);
    node.z = CoordWidth'(index / (size[0] * size[1]));
    return node;
  endfunction

  function int unsigned index(agr_node_t node);
    return int'(node.x) + size[0] * (int'(node.y) + size[1] * int'(node.z));
  endfunction

  function bit port_used(int unsigned port);
    return size[port/2] > 1;
  endfunction

  function int unsigned neighbor(int unsigned from, int unsigned port);
    int unsigned dim = port / 2;
    int unsigned c[3];
    agr_node_t node = coord(from);
    c = '{int'(node.x), int'(node.y), int'(node.z)};
    c[dim] = (c[dim] + ((port % 2) ? size[dim] - 1 : 1)) % size[dim];
    return c[0] + size[0] * (c[1] + size[1] * c[2]);
  endfunction

  // ring distances summed over the dimensions
  function int unsigned hops(int unsigned from, int unsigned to);
    agr_node_t a = coord(from);
    agr_node_t b = coord(to);
    int unsigned ca[3] = '{int'(a.x), int'(a.y), int'(a.z)};
    int unsigned cb[3] = '{int'(b.x), int'(b.y), int'(b.z)};
    int unsigned total = 0;
    for (int d = 0; d < 3; d++) begin
      int unsigned forward = (cb[d] + size[d] - ca[d]) % size[d];
      total += (forward <= size[d] - forward) ? forward : size[d] - forward;
    end
    return total;
  endfunction

  function int unsigned diameter();
    return size[0] / 2 + size[1] / 2 + size[2] / 2;
  endfunction

  // the naming of the reference paper for a 2-cube, x digit first
  function string label(int unsigned index);
    agr_node_t node = coord(index);
    if (size[2] == 1) return $sformatf("%0d%0d", node.x, node.y);
    return $sformatf("%03h", node);
  endfunction

endclass

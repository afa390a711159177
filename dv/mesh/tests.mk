# Mesh tests

TESTS += mesh_smoke
mesh_smoke_FLIST := dv/mesh/tb_mesh.f
mesh_smoke_TOP := tb_mesh
mesh_smoke_SEEDS := 1
mesh_smoke_PLUSARGS := +test=smoke
mesh_smoke_RANDOM_INIT :=

REGRESSION_TESTS += mesh_smoke_random
mesh_smoke_random_FLIST := dv/mesh/tb_mesh.f
mesh_smoke_random_TOP := tb_mesh
mesh_smoke_random_SEEDS := 2
mesh_smoke_random_PLUSARGS := +test=smoke +name=mesh_smoke_random
mesh_smoke_random_RANDOM_INIT := lnc_router

TESTS += mesh_smoke_2x2
mesh_smoke_2x2_FLIST := dv/mesh/tb_mesh_2x2.f
mesh_smoke_2x2_TOP := tb_mesh
mesh_smoke_2x2_SEEDS := 1
mesh_smoke_2x2_REGRESSION_SEEDS := 2
mesh_smoke_2x2_PLUSARGS := +test=smoke +name=mesh_smoke_2x2
mesh_smoke_2x2_RANDOM_INIT := lnc_router

TESTS += mesh_zero_load
mesh_zero_load_FLIST := dv/mesh/tb_mesh.f
mesh_zero_load_TOP := tb_mesh
mesh_zero_load_SEEDS := 1
mesh_zero_load_PLUSARGS := +test=zero_load
mesh_zero_load_RANDOM_INIT :=

TESTS += mesh_throughput
mesh_throughput_FLIST := dv/mesh/tb_mesh_8x8_w64.f
mesh_throughput_TOP := tb_mesh
mesh_throughput_SEEDS := 1
mesh_throughput_PLUSARGS := +test=throughput +warmup=300 +window=600 +loads=400,500
mesh_throughput_RANDOM_INIT :=

REGRESSION_TESTS += mesh_throughput_sweep
mesh_throughput_sweep_FLIST := dv/mesh/tb_mesh_8x8_w64.f
mesh_throughput_sweep_TOP := tb_mesh
mesh_throughput_sweep_SEEDS := 1
mesh_throughput_sweep_PLUSARGS := +test=throughput +name=mesh_throughput_sweep +warmup=200 +window=500 +loads=100,200,300
mesh_throughput_sweep_RANDOM_INIT :=

TESTS += mesh_sizes_3x5_w64
mesh_sizes_3x5_w64_FLIST := dv/mesh/tb_mesh_3x5_w64.f
mesh_sizes_3x5_w64_TOP := tb_mesh
mesh_sizes_3x5_w64_SEEDS := 1
mesh_sizes_3x5_w64_PLUSARGS := +test=smoke +name=mesh_sizes_3x5_w64 +packets=300
mesh_sizes_3x5_w64_RANDOM_INIT := lnc_router

REGRESSION_TESTS += mesh_sizes_3x5_w512
mesh_sizes_3x5_w512_FLIST := dv/mesh/tb_mesh_3x5_w512.f
mesh_sizes_3x5_w512_TOP := tb_mesh
mesh_sizes_3x5_w512_SEEDS := 1
mesh_sizes_3x5_w512_PLUSARGS := +test=smoke +name=mesh_sizes_3x5_w512 +packets=300
mesh_sizes_3x5_w512_RANDOM_INIT := lnc_router

REGRESSION_TESTS += mesh_sizes_16x2_w64
mesh_sizes_16x2_w64_FLIST := dv/mesh/tb_mesh_16x2_w64.f
mesh_sizes_16x2_w64_TOP := tb_mesh
mesh_sizes_16x2_w64_SEEDS := 1
mesh_sizes_16x2_w64_PLUSARGS := +test=smoke +name=mesh_sizes_16x2_w64 +packets=300
mesh_sizes_16x2_w64_RANDOM_INIT := lnc_router

REGRESSION_TESTS += mesh_sizes_16x2_w512
mesh_sizes_16x2_w512_FLIST := dv/mesh/tb_mesh_16x2_w512.f
mesh_sizes_16x2_w512_TOP := tb_mesh
mesh_sizes_16x2_w512_SEEDS := 1
mesh_sizes_16x2_w512_PLUSARGS := +test=smoke +name=mesh_sizes_16x2_w512 +packets=300
mesh_sizes_16x2_w512_RANDOM_INIT := lnc_router

package lcc_store_tb_profile_pkg;

  // class profile shared by the store tests
  function automatic bit [342:0] store_test_profile(int num_paths);
    bit [342:0] profile = '0;
    profile[0+:22] = 8192;  // CWND_MIN
    profile[22+:22] = 4194303;
    profile[44+:22] = 40000;
    profile[66+:16] = 4096;
    profile[82+:20] = 1000;
    profile[102+:20] = 12000;
    profile[122+:3] = 3;
    profile[125+:3] = 4;
    profile[128+:4] = 8;
    profile[132+:8] = 128;
    profile[140+:8] = 64;
    profile[148+:16] = 262;
    profile[164+:16] = 32768;
    profile[180+:16] = 9766;
    profile[196+:32] = 328;
    profile[228+:32] = 6553600;
    profile[260+:8] = 1;
    profile[268+:5] = num_paths;
    profile[273+:12] = 6;  // PENDING_LIMIT
    profile[285+:4] = 8;
    profile[289+:4] = 1;
    profile[293+:4] = 2;
    profile[297+:4] = 4;
    profile[301+:3] = 3;
    profile[304+:16] = 977;  // RTO_MIN
    profile[320+:4] = 4;
    profile[324+:3] = 6;
    profile[327+:16] = 65535;
    return profile;
  endfunction

endpackage

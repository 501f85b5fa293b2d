# CLOCK
set clk_name clk
set clk_period 1876
create_clock -name $clk_name -period $clk_period [get_ports clk]

# PORT BUDGETS
# The mesh station, the AXI interconnect and the APB bridge launch from and
# capture into flops on the same clock. Each side of a port gets 30% of the
# period (560 ps), which covers a neighbour's clock-to-output at the slow
# corner (about 90 ps) and the route between the blocks, and leaves 1,316 ps
# for the slice's first or last stage.
#
# The earliest input arrives 35 ps after the edge, a neighbour flop's
# clock-to-output at the fast corner with no logic after it. The minimum
# output delay of -10 ps stands for the hold time of a neighbour's capture
# flop at the fast corner (under 7 ps), with no credit taken for the route.
set input_max 560
set input_min 35
set output_max 560
set output_min -10

set data_inputs [all_inputs -no_clocks]

# BEGIN GENERATED BUDGETS
# Written by syn/port_budget.py from the synthesized port timing of every
# unit with 100 ps of route between units. Regenerate, do not edit.
set unit_port_budgets {
  sfl_axi_master {
    {output 1125 axi_mshr_accept_tag {5}}
    {output 1135 axi_mshr_accept_tag {4}}
    {output 1145 axi_mshr_accept_tag {0-1}}
    {output 1160 axi_mshr_accept_tag {2-3}}
    {output 1070 axi_mshr_accept_valid {}}
    {output 815 axi_mshr_read_req_ready {}}
    {output 810 axi_mshr_read_rsp {350-449}}
    {output 815 axi_mshr_read_rsp {1-349}}
    {output 820 axi_mshr_read_rsp {450-519}}
    {output 845 axi_mshr_read_rsp {520}}
    {output 850 axi_mshr_read_rsp {0}}
    {output 1005 axi_mshr_read_rsp {526}}
    {output 1030 axi_mshr_read_rsp {523}}
    {output 1055 axi_mshr_read_rsp {525}}
    {output 1070 axi_mshr_read_rsp {524}}
    {output 1100 axi_mshr_read_rsp {521}}
    {output 1135 axi_mshr_read_rsp {522}}
    {output 1330 axi_mshr_read_rsp_valid {}}
    {output 900 axi_read_err_event {45-83}}
    {output 920 axi_read_err_event {86}}
    {output 930 axi_read_err_event {43-44 84}}
    {output 940 axi_read_err_event {8-9}}
    {output 945 axi_read_err_event {16-21}}
    {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
    {output 1025 axi_read_err_event {5}}
    {output 830 axi_wbb_write_req_ready {}}
    {output 1025 axi_wbb_write_rsp {0}}
    {output 1230 axi_wbb_write_rsp {4 6}}
    {output 1245 axi_wbb_write_rsp {1-3}}
    {output 1250 axi_wbb_write_rsp {5}}
    {output 1205 axi_wbb_write_rsp_valid {}}
    {output 900 axi_write_err_event {43-56 58-59 61-83}}
    {output 920 axi_write_err_event {85}}
    {output 930 axi_write_err_event {57 60 84}}
    {output 935 axi_write_err_event {8-9}}
    {output 945 axi_write_err_event {16-21}}
    {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
    {input 1165 mshr_axi_read_req {0-2 4-18 20-34 36-47}}
    {input 1175 mshr_axi_read_req {3 19 35}}
    {input 855 mshr_axi_read_req_valid {}}
    {input 1525 mshr_axi_read_rsp_ready {}}
    {input 760 wbb_axi_write_req {584-625}}
    {input 800 wbb_axi_write_req {0-583}}
    {input 960 wbb_axi_write_req {626-629}}
    {input 965 wbb_axi_write_req {630-631}}
    {input 515 wbb_axi_write_req_valid {}}
  }
  sfl_data_array {
    {output 935 data_err_event {86}}
    {output 955 data_err_event {85}}
    {output 960 data_err_event {1-2 13-14 28-39 43-84 87}}
    {output 965 data_err_event {0 3-4 8-12 15}}
    {output 1020 data_err_event {5-7 16-27 40-42 88}}
    {output 1055 data_err_event {89}}
    {output 1085 data_ingress_wdb_free_p5 {5}}
    {output 1120 data_ingress_wdb_free_p5 {0}}
    {output 1135 data_ingress_wdb_free_p5 {3}}
    {output 1140 data_ingress_wdb_free_p5 {2 4}}
    {output 1145 data_ingress_wdb_free_p5 {1}}
    {output 1010 data_ingress_wdb_read_p4 {0-4}}
    {output 1555 data_ingress_wdb_read_p4 {5}}
    {output 1110 data_mshr_fill_ready {}}
    {output 1660 data_pipe_stall_req {}}
    {output 970 data_rsp_push_p6 {0-533}}
    {output 1070 data_rsp_push_valid_p6 {}}
    {output 970 data_wbb_data_p6 {0-583}}
    {output 1170 data_wbb_data_p6 {588}}
    {output 1215 data_wbb_data_p6 {589}}
    {output 1235 data_wbb_data_p6 {586-587}}
    {output 1280 data_wbb_data_p6 {585}}
    {output 1305 data_wbb_data_p6 {584}}
    {input 710 ingress_wdb_rdata {16-19}}
    {input 720 ingress_wdb_rdata {66-67 70-71}}
    {input 725 ingress_wdb_rdata {64-65 68-69}}
    {input 730 ingress_wdb_rdata {8-9 12-13 20 22-23 26-27 30-31 34-35 38-39 42-43 46-47 50-51 54-55 58-59 62-63}}
    {input 735 ingress_wdb_rdata {10-11 14-15 21 24-25 28-29 32-33 36-37 40-41 44-45 48-49 52-53 56-57 60-61}}
    {input 745 ingress_wdb_rdata {7}}
    {input 755 ingress_wdb_rdata {0-6 72-583}}
    {input 360 mshr_data_fill {520}}
    {input 375 mshr_data_fill {521-522}}
    {input 385 mshr_data_fill {523}}
    {input 425 mshr_data_fill {532}}
    {input 665 mshr_data_fill {224 308 409}}
    {input 670 mshr_data_fill {17-18 31 47-48 54 62 97 104 109 116-117 120 126 133 148 156 159 172 182 186 206 210 216 219 223 225 227-228 236 240 242 244-245 250 252-254 281 288 296 298 304 312-313 316 392 395-396 398 400 411 416 420 423-424 430 434 439 444 454 463 469 496 502 518}}
    {input 675 mshr_data_fill {11 21 23-25 28-30 33-35 38 40 42 50 52 55-56 63-64 70 81 83 86-89 91-94 99-103 107-108 111-112 122 134 139 144 149 151 153 157-158 161-163 165-166 176 178 187-189 192 198 202 208-209 213 215 220 230 232 234 237-239 247 251 255 262 264 274 285-287 289 292 294-295 300 302 306 311 314 319-320 393-394 401-402 405 413-415 417 419 422 427 429 431-432 436 438 442 445-446 453 455 457-458 461 464-466 471 481 483-484 486 492-494 503-504 508 511-512 517 519}}
    {input 680 mshr_data_fill {39 43-45 51 59 69 71-73 82 90 95 98 115 119 121 123 127-128 130 135 140 142 145 152 160 164 167 173-175 183-184 193-194 211 214 229 231 246 258 261 263 266 277 279 318 322-323 326 397 403 407 440 443 462 470 478-479 482 485 500 507 515}}
    {input 685 mshr_data_fill {150 195 435}}
    {input 690 mshr_data_fill {16 61 96 222 248 375-376 384 408}}
    {input 695 mshr_data_fill {12 15 26 32 46 53 60 74-75 110 125 132 170 181 185 190 199-201 204-205 207 212 218 233 235 241 256 270 272-273 280 297 303 315 317 343 350 352 368 383 390 399 406 421 437 448 451-452 456 472 488 490 499 501 506 516}}
    {input 700 mshr_data_fill {9 13 20 22 41 49 57 68 77 79 85 105 113 118 129 136-138 141 146-147 154-155 168 180 191 197 217 243 249 259-260 267 269 276 278 283-284 290-291 309 325 338 344-345 349 353-356 362 364 370 374 380-381 385 389 391 412 425 428 449 460 473 477 480 487 491 495 498 510 514}}
    {input 705 mshr_data_fill {36-37 65-66 80 106 131 179 226 299 310 327 339 341 346 360 387 433 447 450 513}}
    {input 710 mshr_data_fill {257}}
    {input 715 mshr_data_fill {14 27 124 196 203 301 331 373 382 426 497 505}}
    {input 720 mshr_data_fill {10 19 58 143 171 265 307 328 334-337 340 342 348 357-359 372 388 404 441 459 468 476 489 509}}
    {input 725 mshr_data_fill {76 78 84 114 169 221 275 282 293 305 321 324 351 363 365-366 410 474}}
    {input 730 mshr_data_fill {1 7 347 378 418 475}}
    {input 735 mshr_data_fill {2 4 268}}
    {input 740 mshr_data_fill {329 367 369}}
    {input 745 mshr_data_fill {5 177 330 332 377 379}}
    {input 750 mshr_data_fill {0 8 67 371 386 467}}
    {input 755 mshr_data_fill {6 361}}
    {input 770 mshr_data_fill {271}}
    {input 775 mshr_data_fill {333}}
    {input 805 mshr_data_fill {3}}
    {input 875 mshr_data_fill {524-531}}
    {input 1030 pipe_data_cmd_p3 {1-12 26-30}}
    {input 1065 pipe_data_cmd_p3 {86}}
    {input 1095 pipe_data_cmd_p3 {79-85}}
    {input 1105 pipe_data_cmd_p3 {0}}
    {input 1170 pipe_data_cmd_p3 {24}}
    {input 1200 pipe_data_cmd_p3 {13}}
    {input 1235 pipe_data_cmd_p3 {15}}
    {input 1340 pipe_data_cmd_p3 {18}}
    {input 1350 pipe_data_cmd_p3 {19}}
    {input 1355 pipe_data_cmd_p3 {20}}
    {input 1360 pipe_data_cmd_p3 {17}}
    {input 1365 pipe_data_cmd_p3 {16}}
    {input 1505 pipe_data_cmd_p3 {14 23}}
    {input 1520 pipe_data_cmd_p3 {21}}
    {input 1530 pipe_data_cmd_p3 {25}}
    {input 1535 pipe_data_cmd_p3 {31}}
    {input 1540 pipe_data_cmd_p3 {32}}
    {input 1545 pipe_data_cmd_p3 {22}}
    {input 1555 pipe_data_cmd_p3 {77-78}}
    {input 1560 pipe_data_cmd_p3 {75}}
    {input 1570 pipe_data_cmd_p3 {76 87}}
    {input 1630 pipe_data_cmd_p3 {41-46}}
    {input 1635 pipe_data_cmd_p3 {47-48}}
    {input 1640 pipe_data_cmd_p3 {49-74}}
    {input 1655 pipe_data_cmd_p3 {33-40}}
    {input 1015 pipe_stall {}}
  }
  sfl_err_rec {
    {input 930 err_events {269}}
    {input 935 err_events {629}}
    {input 955 err_events {365}}
    {input 960 err_events {0-15 28-31 40-42 101-105 130-132 177 185-187 196-207 220-222 268 270-301 313-357 360-364 366-367 370-375 382-402 445 447-457 460-465 472-492 536-624 626 630-637 641-645 658-672 715 717}}
    {input 965 err_events {359}}
    {input 975 err_events {719}}
    {input 990 err_events {89}}
    {input 1015 err_events {180 183-184}}
    {input 1020 err_events {16-27 32-39 85 87 175 181-182 188-195 267 310 625 638-640 646-657 673-714}}
    {input 1025 err_events {43-84 208-219 223-265 302-309 311-312}}
    {input 1035 err_events {376-381 466-471}}
    {input 1040 err_events {86 368-369}}
    {input 1045 err_events {266 458-459 627-628}}
    {input 1050 err_events {403-404 444 507 510 534}}
    {input 1055 err_events {358 716}}
    {input 1060 err_events {446 535}}
    {input 1065 err_events {88 129}}
    {input 1075 err_events {718}}
    {input 1080 err_events {493-506 508-509 511-533}}
    {input 1085 err_events {405-443}}
    {input 1100 err_events {98-100 122-128}}
    {input 1105 err_events {96}}
    {input 1110 err_events {90}}
    {input 1115 err_events {106-112 117 178}}
    {input 1120 err_events {148}}
    {input 1125 err_events {97 118-121 176}}
    {input 1135 err_events {133-139 141-147 149-173}}
    {input 1145 err_events {174}}
    {input 1150 err_events {95}}
    {input 1155 err_events {113-114}}
    {input 1165 err_events {140}}
    {input 1170 err_events {91-94}}
    {input 1175 err_events {115-116}}
    {input 1285 err_events {179}}
    {output 970 err_regs_status {39}}
    {output 975 err_regs_status {24 35 40-41 43 99}}
    {output 980 err_regs_status {37 102 120}}
    {output 985 err_regs_status {13 30 56}}
    {output 990 err_regs_status {5 15 17 21 31 42 118}}
    {output 995 err_regs_status {6 16 22 29 34 88 117 124}}
    {output 1000 err_regs_status {2 20 33 48 65 71 79 90 93 101 107 111 126}}
    {output 1005 err_regs_status {12 14 32 38 62 83 96 130-131}}
    {output 1010 err_regs_status {18-19 28 57 59 85-86 95 97 100 122-123}}
    {output 1015 err_regs_status {8 36 58 98 104 121}}
    {output 1020 err_regs_status {4 44 49 52 60-61 66 84 87 92 94 103 108 127}}
    {output 1025 err_regs_status {0 11 45-46 54 64 68 74-75 89 105}}
    {output 1030 err_regs_status {47 63 67 72 78 82}}
    {output 1035 err_regs_status {1 3 9 25 51 69 81 129}}
    {output 1040 err_regs_status {10 26 55 70 73 76 91 115 119 125}}
    {output 1045 err_regs_status {7 23 112 116 128}}
    {output 1050 err_regs_status {106}}
    {output 1055 err_regs_status {27 50 77 110 113-114}}
    {output 1060 err_regs_status {109}}
    {output 1065 err_regs_status {53 80}}
    {input 775 regs_err_ctrl {17}}
    {input 790 regs_err_ctrl {2 13}}
    {input 810 regs_err_ctrl {5 8}}
    {input 820 regs_err_ctrl {6-7 12}}
    {input 830 regs_err_ctrl {1 4 9-11}}
    {input 875 regs_err_ctrl {3}}
    {input 970 regs_err_ctrl {15}}
    {input 985 regs_err_ctrl {14}}
    {input 990 regs_err_ctrl {0}}
    {input 1120 regs_err_ctrl {19}}
    {input 1130 regs_err_ctrl {30}}
    {input 1150 regs_err_ctrl {22 25 29}}
    {input 1155 regs_err_ctrl {26-28}}
    {input 1160 regs_err_ctrl {18 23-24}}
    {input 1165 regs_err_ctrl {16}}
    {input 1170 regs_err_ctrl {21}}
    {input 1190 regs_err_ctrl {20}}
  }
  sfl_ingress {
    {input 835 data_ingress_wdb_free_p5 {1}}
    {input 840 data_ingress_wdb_free_p5 {2}}
    {input 845 data_ingress_wdb_free_p5 {3-4}}
    {input 860 data_ingress_wdb_free_p5 {0}}
    {input 895 data_ingress_wdb_free_p5 {5}}
    {input 430 data_ingress_wdb_read_p4 {5}}
    {input 975 data_ingress_wdb_read_p4 {0-4}}
    {output 920 ingress_err_event {88}}
    {output 940 ingress_err_event {86}}
    {output 955 ingress_err_event {43-84}}
    {output 960 ingress_err_event {16-27 39 85}}
    {output 965 ingress_err_event {32-38 87}}
    {output 990 ingress_err_event {89}}
    {output 1020 ingress_err_event {0-15 28-31 40-42}}
    {output 360 ingress_maint_op_taken {}}
    {output 1175 ingress_mshr_wdb_grant {}}
    {output 800 ingress_pipe_op_p0 {64}}
    {output 825 ingress_pipe_op_p0 {61-63 65 85 93}}
    {output 830 ingress_pipe_op_p0 {59 72 82 86 89 91}}
    {output 835 ingress_pipe_op_p0 {60 66-68 73-74 76-77 83-84 87-88 90 92}}
    {output 840 ingress_pipe_op_p0 {75}}
    {output 850 ingress_pipe_op_p0 {69-71}}
    {output 880 ingress_pipe_op_p0 {54}}
    {output 895 ingress_pipe_op_p0 {55 142}}
    {output 905 ingress_pipe_op_p0 {0-3}}
    {output 915 ingress_pipe_op_p0 {47-48 52-53}}
    {output 925 ingress_pipe_op_p0 {139-141 143}}
    {output 930 ingress_pipe_op_p0 {28-46 49-51}}
    {output 1085 ingress_pipe_op_p0 {136}}
    {output 1095 ingress_pipe_op_p0 {110 118-119 127}}
    {output 1100 ingress_pipe_op_p0 {81 115 126 128-132}}
    {output 1105 ingress_pipe_op_p0 {117 134 137}}
    {output 1110 ingress_pipe_op_p0 {78-80 111-114 116 120-125 133 135}}
    {output 1125 ingress_pipe_op_p0 {138}}
    {output 1155 ingress_pipe_op_p0 {96 98 100 105 107}}
    {output 1160 ingress_pipe_op_p0 {95 97 101 103 106 109}}
    {output 1165 ingress_pipe_op_p0 {99}}
    {output 1170 ingress_pipe_op_p0 {94 102 104 108}}
    {output 1205 ingress_pipe_op_p0 {11}}
    {output 1215 ingress_pipe_op_p0 {4-10}}
    {output 1240 ingress_pipe_op_p0 {19}}
    {output 1245 ingress_pipe_op_p0 {27}}
    {output 1250 ingress_pipe_op_p0 {12-18}}
    {output 1255 ingress_pipe_op_p0 {20-26 57-58}}
    {output 1260 ingress_pipe_op_p0 {56}}
    {output 1355 ingress_pipe_op_p0 {145}}
    {output 1380 ingress_pipe_op_p0 {144}}
    {output 1625 ingress_pipe_stall_req {}}
    {output 1565 ingress_pipe_starve {75}}
    {output 1575 ingress_pipe_starve {37}}
    {output 1585 ingress_pipe_starve {11}}
    {output 1595 ingress_pipe_starve {5 70}}
    {output 1605 ingress_pipe_starve {42 60 63 73}}
    {output 1610 ingress_pipe_starve {38-41 44-46 49 51-56 58-59 64-66 68-69 71}}
    {output 1615 ingress_pipe_starve {36 43 47-48 50 57 61-62 67 72 74}}
    {output 1620 ingress_pipe_starve {14-15 24-25 29 32 35}}
    {output 1625 ingress_pipe_starve {3 8 12-13 16-23 26-28 30-31 33}}
    {output 1630 ingress_pipe_starve {1 4 6-7 9-10 34}}
    {output 1635 ingress_pipe_starve {0 2}}
    {output 905 ingress_req_err_event {88}}
    {output 925 ingress_req_err_event {86}}
    {output 960 ingress_req_err_event {8-10 16-27 43-84}}
    {output 1005 ingress_req_err_event {89}}
    {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
    {output 1225 ingress_wdb_rdata {0-6 72-583}}
    {output 1235 ingress_wdb_rdata {7}}
    {output 1245 ingress_wdb_rdata {10 14 24 28 32 36 40 44 48 52 56 60}}
    {output 1250 ingress_wdb_rdata {8-9 11-13 15 20-23 25-27 29-31 33-35 37-39 41-43 45-47 49-51 53-55 57-59 61-63}}
    {output 1255 ingress_wdb_rdata {64 68}}
    {output 1260 ingress_wdb_rdata {65-67 69-71}}
    {output 1270 ingress_wdb_rdata {16-19}}
    {input 840 maint_ingress_init_done {}}
    {input 630 maint_ingress_op {58}}
    {input 675 maint_ingress_op {20-21 24-25}}
    {input 680 maint_ingress_op {22-23}}
    {input 685 maint_ingress_op {18 26 56}}
    {input 690 maint_ingress_op {12-13 16-17 19 27 57}}
    {input 695 maint_ingress_op {14-15}}
    {input 705 maint_ingress_op {4-5 8-9}}
    {input 710 maint_ingress_op {6-7}}
    {input 715 maint_ingress_op {10}}
    {input 725 maint_ingress_op {11}}
    {input 1090 maint_ingress_op {0-3}}
    {input 1120 maint_ingress_op {28-29 39}}
    {input 1125 maint_ingress_op {30-38 40-47}}
    {input 1135 maint_ingress_op {48-55}}
    {input 750 maint_ingress_op_valid {}}
    {input 815 mshr_ingress_wdb_free {5}}
    {input 825 mshr_ingress_wdb_free {0 3}}
    {input 830 mshr_ingress_wdb_free {1}}
    {input 835 mshr_ingress_wdb_free {2 4}}
    {input 425 mshr_ingress_wdb_read {5}}
    {input 985 mshr_ingress_wdb_read {0-4}}
    {input 975 pipe_ingress_hold {}}
    {input 1040 pipe_ingress_outcome_p3 {11-15}}
    {input 1120 pipe_ingress_outcome_p3 {0}}
    {input 1160 pipe_ingress_outcome_p3 {1}}
    {input 1170 pipe_ingress_outcome_p3 {2}}
    {input 1265 pipe_ingress_outcome_p3 {3}}
    {input 1290 pipe_ingress_outcome_p3 {5}}
    {input 1330 pipe_ingress_outcome_p3 {4}}
    {input 1375 pipe_ingress_outcome_p3 {16}}
    {input 1405 pipe_ingress_outcome_p3 {7-8}}
    {input 1425 pipe_ingress_outcome_p3 {6}}
    {input 1490 pipe_ingress_outcome_p3 {10}}
    {input 1520 pipe_ingress_outcome_p3 {9}}
    {input 1015 pipe_stall {}}
    {input 510 wake {3-4 19-20 35-36 51-52}}
    {input 515 wake {12 28 44 60}}
    {input 520 wake {6-8 15-16 22-24 29 31-32 38-40 47-48 54-56 63-64}}
    {input 525 wake {5 13 21 37 45 53 61}}
    {input 530 wake {10 14 17-18 26 30 33-34 42 46 50 58 62 65-66}}
    {input 535 wake {9 11 25 27 41 43 49 57 59}}
    {input 620 wake {68}}
    {input 625 wake {72 76 80 84 120}}
    {input 630 wake {99-100 115-116}}
    {input 635 wake {70 83 86 88}}
    {input 640 wake {67 78 92 104 117 119 124}}
    {input 645 wake {69 71 77 79 85 87 101 103 111 118 125 127-128}}
    {input 650 wake {81 97 102 109 112-113 126}}
    {input 655 wake {73 75 89 93 95-96 105 110 121-123 129}}
    {input 660 wake {74 82 90 94 106 108 130}}
    {input 665 wake {91 107}}
    {input 685 wake {98 114}}
    {input 765 wake {0-1}}
    {input 960 wake {2}}
  }
  sfl_maint {
    {input 435 cfg_live {69-70}}
    {input 480 cfg_live {66}}
    {input 505 cfg_live {68}}
    {input 515 cfg_live {65}}
    {input 520 cfg_live {64}}
    {input 540 cfg_live {67}}
    {input 875 cfg_live {33 48-49 51}}
    {input 880 cfg_live {32 38 40-41 43 57-59}}
    {input 885 cfg_live {16 19 35 46 50 56}}
    {input 890 cfg_live {0-1 3 6 8-9 11 18 24-27}}
    {input 895 cfg_live {14 17}}
    {input 905 cfg_live {34 52-53}}
    {input 910 cfg_live {36-37 42 44-45 54-55 60-61 63}}
    {input 915 cfg_live {20-21 29 39 47 62}}
    {input 920 cfg_live {2 4-5 10 12-13 22-23 28 31}}
    {input 925 cfg_live {7 15 30}}
    {input 1620 ingress_maint_op_taken {}}
    {output 1140 maint_ingress_init_done {}}
    {output 845 maint_ingress_op {48-52}}
    {output 850 maint_ingress_op {53-55}}
    {output 855 maint_ingress_op {30-38 40-47}}
    {output 860 maint_ingress_op {28-29 39}}
    {output 890 maint_ingress_op {0-3}}
    {output 1255 maint_ingress_op {11}}
    {output 1265 maint_ingress_op {10}}
    {output 1270 maint_ingress_op {6-7}}
    {output 1275 maint_ingress_op {4-5 8-9}}
    {output 1285 maint_ingress_op {14-15}}
    {output 1290 maint_ingress_op {12-13 16-17 19 27}}
    {output 1295 maint_ingress_op {18 26 57}}
    {output 1300 maint_ingress_op {22-23 56}}
    {output 1305 maint_ingress_op {20-21 24-25}}
    {output 1350 maint_ingress_op {58}}
    {output 1230 maint_ingress_op_valid {}}
    {output 1015 maint_pred_flush {0-1}}
    {output 1045 maint_pred_flush {2}}
    {output 1230 maint_sampler_rotate {}}
    {output 980 maint_status {40}}
    {output 1000 maint_status {0}}
    {output 1020 maint_status {35}}
    {output 1025 maint_status {31}}
    {output 1030 maint_status {1 32 34}}
    {output 1035 maint_status {36}}
    {output 1040 maint_status {18 33 37-38}}
    {output 1045 maint_status {19-20 23 29}}
    {output 1050 maint_status {22 26}}
    {output 1055 maint_status {24}}
    {output 1065 maint_status {30}}
    {output 1080 maint_status {2 4-5 13 21 25}}
    {output 1085 maint_status {3 9 12 16-17 28}}
    {output 1090 maint_status {6-8 10-11 14-15}}
    {output 1135 maint_status {27}}
    {output 1605 maint_status {39}}
    {input 1205 pipe_maint_outcome_p3 {19}}
    {input 1385 pipe_maint_outcome_p3 {6}}
    {input 1390 pipe_maint_outcome_p3 {3-5}}
    {input 1410 pipe_maint_outcome_p3 {1}}
    {input 1415 pipe_maint_outcome_p3 {2}}
    {input 1420 pipe_maint_outcome_p3 {18}}
    {input 1455 pipe_maint_outcome_p3 {8-13}}
    {input 1460 pipe_maint_outcome_p3 {15}}
    {input 1475 pipe_maint_outcome_p3 {0}}
    {input 1505 pipe_maint_outcome_p3 {16}}
    {input 1515 pipe_maint_outcome_p3 {17}}
    {input 1530 pipe_maint_outcome_p3 {14}}
    {input 1585 pipe_maint_outcome_p3 {7}}
    {input 1020 pred_init_done {}}
    {input 1005 pred_maint_flush_done {}}
    {input 785 regs_maint_cmd {7}}
    {input 795 regs_maint_cmd {6}}
    {input 845 regs_maint_cmd {8-9}}
    {input 1000 regs_maint_cmd {10}}
    {input 1005 regs_maint_cmd {4-5 11-12 14-17}}
    {input 1010 regs_maint_cmd {13}}
    {input 1020 regs_maint_cmd {18-22 24-39 42-57 63}}
    {input 1025 regs_maint_cmd {23 40-41 58-59}}
    {input 1045 regs_maint_cmd {60 62}}
    {input 1050 regs_maint_cmd {61}}
    {input 1170 regs_maint_cmd {64}}
    {input 1365 regs_maint_cmd {0}}
    {input 1375 regs_maint_cmd {2-3}}
    {input 1390 regs_maint_cmd {1}}
    {input 1015 sampler_init_done {}}
    {input 1015 wbb_tracker_busy {1 3 8 16-18 20 22-25 32-35 38-43 45-46 48 50-51 57-58 60-62}}
    {input 1020 wbb_tracker_busy {0 2 4 6 9-11 15 19 21 26-27 29-30 44 47 52 54-55 59 63}}
    {input 1025 wbb_tracker_busy {5 7 12-14 28 36-37 49 53}}
    {input 1030 wbb_tracker_busy {31 56}}
    {input 910 wbb_tracker_error {19 31 40 47}}
    {input 915 wbb_tracker_error {0 3 9 11-14 22-23 27-29 36-38 41 44-46 48 50 52 57 59-60 63}}
    {input 920 wbb_tracker_error {2 5 20 62}}
    {input 930 wbb_tracker_error {21 25 53}}
    {input 935 wbb_tracker_error {1 4 6-7 10 15 18 24 30 32-35 39 42-43 49 56 58 61}}
    {input 940 wbb_tracker_error {8 16-17 26 51 54-55}}
    {input 510 wbb_tracker_freed {0-1 16-17 32-33 48-49}}
    {input 515 wbb_tracker_freed {9 25 41 57}}
    {input 520 wbb_tracker_freed {3-5 12-13 19-21 26 28-29 35-37 44-45 51-53 60-61}}
    {input 525 wbb_tracker_freed {2 10 18 34 42 50 58}}
    {input 530 wbb_tracker_freed {7 11 14-15 23 27 30-31 39 43 47 55 59 62-63}}
    {input 535 wbb_tracker_freed {6 8 22 24 38 40 46 54 56}}
  }
  sfl_mshr {
    {input 825 axi_mshr_accept_tag {2-3}}
    {input 835 axi_mshr_accept_tag {0-1}}
    {input 845 axi_mshr_accept_tag {4}}
    {input 855 axi_mshr_accept_tag {5}}
    {input 910 axi_mshr_accept_valid {}}
    {input 1165 axi_mshr_read_req_ready {}}
    {input 845 axi_mshr_read_rsp {522}}
    {input 880 axi_mshr_read_rsp {521}}
    {input 910 axi_mshr_read_rsp {524}}
    {input 925 axi_mshr_read_rsp {525}}
    {input 950 axi_mshr_read_rsp {523}}
    {input 975 axi_mshr_read_rsp {526}}
    {input 1135 axi_mshr_read_rsp {0 520}}
    {input 1165 axi_mshr_read_rsp {1-349 450-519}}
    {input 1170 axi_mshr_read_rsp {350-449}}
    {input 650 axi_mshr_read_rsp_valid {}}
    {input 870 data_mshr_fill_ready {}}
    {input 810 ingress_mshr_wdb_grant {}}
    {input 710 ingress_wdb_rdata {16-19}}
    {input 720 ingress_wdb_rdata {66-67 70-71}}
    {input 725 ingress_wdb_rdata {64-65 68-69}}
    {input 730 ingress_wdb_rdata {8-9 12-13 20 22-23 26-27 30-31 34-35 38-39 42-43 46-47 50-51 54-55 58-59 62-63}}
    {input 735 ingress_wdb_rdata {10-11 14-15 21 24-25 28-29 32-33 36-37 40-41 44-45 48-49 52-53 56-57 60-61}}
    {input 745 ingress_wdb_rdata {7}}
    {input 755 ingress_wdb_rdata {0-6 72-583}}
    {output 1020 mshr_any_free {}}
    {output 805 mshr_axi_read_req {19 35}}
    {output 810 mshr_axi_read_req {3}}
    {output 815 mshr_axi_read_req {0-2 4-18 20-34 36-41 46}}
    {output 820 mshr_axi_read_req {42-45 47}}
    {output 1125 mshr_axi_read_req_valid {}}
    {output 460 mshr_axi_read_rsp_ready {}}
    {output 1105 mshr_data_fill {524-531}}
    {output 1175 mshr_data_fill {3}}
    {output 1205 mshr_data_fill {333}}
    {output 1215 mshr_data_fill {271}}
    {output 1225 mshr_data_fill {6 361}}
    {output 1230 mshr_data_fill {0 8 67 371 386}}
    {output 1235 mshr_data_fill {5 332 377 467}}
    {output 1240 mshr_data_fill {177 329-330 367 369 379}}
    {output 1245 mshr_data_fill {268}}
    {output 1250 mshr_data_fill {1-2 4 7 347 475}}
    {output 1255 mshr_data_fill {76 84 114 169 282 293 305 324 351 378 410 418 474}}
    {output 1260 mshr_data_fill {10 19 78 143 171 221 265 275 307 321 328 334-335 340 348 357-359 363 365-366 372 388 404 441 468 476 489}}
    {output 1265 mshr_data_fill {14 27 58 124 196 203 301 331 336-337 342 373 426 459 497 505 509}}
    {output 1270 mshr_data_fill {382}}
    {output 1275 mshr_data_fill {36-37 65-66 131 179 257 310 327 346 360 447 513}}
    {output 1280 mshr_data_fill {9 13 41 49 57 79-80 85 106 118 129 137-138 141 154 168 180 191 197 217 226 243 249 259-260 276 278 283-284 299 309 325 339 341 344-345 349 354-356 362 364 370 374 380 385 387 389 391 412 425 433 449-450 473 477 491 495 498 510 514}}
    {output 1285 mshr_data_fill {12 15 20 22 26 32 53 60 68 74-75 77 105 110 113 125 132 136 146-147 155 170 185 190 199-201 204-205 207 212 218 233 235 241 256 267 269-270 272-273 280 290-291 297 303 315 317 338 343 353 368 381 383 390 399 406 421 428 437 448 451-452 460 472 480 487-488 490 499 501 506 516}}
    {output 1290 mshr_data_fill {16 46 61 96 181 222 248 350 352 375-376 408 456}}
    {output 1295 mshr_data_fill {384}}
    {output 1300 mshr_data_fill {39 43-45 51 72-73 95 98 115 121 123 127-128 130 135 140 150 173-174 183-184 193 195 211 229 246 261 263 266 277 279 323 397 435 443 462 470 482 507}}
    {output 1305 mshr_data_fill {11 21 23 30 33-35 38 40 42 50 52 55 59 64 69-71 81-83 86-87 89-91 93-94 101-102 107-108 111 119 122 134 142 144-145 151-152 158 160 162-167 175-176 178 189 192 194 198 202 208-209 213-215 220 230-231 234 237-239 247 251 255 258 262 264 274 285-287 289 292 294 300 302 311 314 318-320 322 326 393-394 402-403 405 407 413 417 419 422 427 429 432 436 438 440 445-446 453 455 457 461 464 466 478-479 483-486 492 494 500 504 508 511-512 515 517 519}}
    {output 1310 mshr_data_fill {17-18 24-25 28-29 31 47 54 56 62-63 88 92 97 99-100 103-104 109 112 116-117 120 126 133 139 148-149 153 156-157 159 161 172 182 186-188 206 210 216 219 223 225 227-228 232 236 240 242 244-245 250 253-254 281 288 295-296 298 304 306 312-313 316 392 395-396 398 400-401 411 414-416 420 423-424 430-431 434 439 442 444 454 458 463 465 471 481 493 502-503 518}}
    {output 1315 mshr_data_fill {48 224 252 308 409 469 496}}
    {output 1555 mshr_data_fill {532}}
    {output 1600 mshr_data_fill {523}}
    {output 1605 mshr_data_fill {521}}
    {output 1610 mshr_data_fill {522}}
    {output 1620 mshr_data_fill {520}}
    {output 1295 mshr_freed {31 47}}
    {output 1315 mshr_freed {24}}
    {output 1320 mshr_freed {7 15 23 27 39-41 63}}
    {output 1325 mshr_freed {6 8 22 26 28-29 38 43 54-56}}
    {output 1330 mshr_freed {14 30 35 42 45-46 59 62}}
    {output 1335 mshr_freed {2 34 44 51 58 60-61}}
    {output 1340 mshr_freed {4 10-12 18 20 25 36 50 52 57}}
    {output 1345 mshr_freed {0 3 16 19 21 37}}
    {output 1350 mshr_freed {32 48-49}}
    {output 1355 mshr_freed {5 9 13 17 33 53}}
    {output 1360 mshr_freed {1}}
    {output 1145 mshr_ingress_wdb_free {2 4}}
    {output 1150 mshr_ingress_wdb_free {1}}
    {output 1155 mshr_ingress_wdb_free {0 3}}
    {output 1170 mshr_ingress_wdb_free {5}}
    {output 995 mshr_ingress_wdb_read {0-4}}
    {output 1555 mshr_ingress_wdb_read {5}}
    {output 1570 mshr_pipe_free_count {0}}
    {output 1585 mshr_pipe_free_count {4-5}}
    {output 1600 mshr_pipe_free_count {1-3}}
    {output 1615 mshr_pipe_free_count {6}}
    {output 1120 mshr_pipe_free_index {1}}
    {output 1125 mshr_pipe_free_index {2}}
    {output 1185 mshr_pipe_free_index {3}}
    {output 1205 mshr_pipe_free_index {0}}
    {output 1210 mshr_pipe_free_index {5}}
    {output 1220 mshr_pipe_free_index {4}}
    {output 1475 mshr_pipe_join_ok_p3 {}}
    {output 405 mshr_pipe_lookup_p1 {22}}
    {output 435 mshr_pipe_lookup_p1 {20}}
    {output 440 mshr_pipe_lookup_p1 {2 4 11}}
    {output 445 mshr_pipe_lookup_p1 {1 6-8 10 12}}
    {output 450 mshr_pipe_lookup_p1 {0 3 5 9 13-15}}
    {output 470 mshr_pipe_lookup_p1 {21}}
    {output 515 mshr_pipe_lookup_p1 {19}}
    {output 585 mshr_pipe_lookup_p1 {18}}
    {output 605 mshr_pipe_lookup_p1 {17}}
    {output 625 mshr_pipe_lookup_p1 {16}}
    {output 965 mshr_rsp_fill_push {0-532}}
    {output 1025 mshr_rsp_fill_push {533}}
    {output 1065 mshr_rsp_fill_push_valid {}}
    {input 760 pipe_mshr_check_p2 {43}}
    {input 765 pipe_mshr_check_p2 {45-47}}
    {input 795 pipe_mshr_check_p2 {44}}
    {input 830 pipe_mshr_check_p2 {39 48}}
    {input 845 pipe_mshr_check_p2 {28 42}}
    {input 855 pipe_mshr_check_p2 {37}}
    {input 865 pipe_mshr_check_p2 {3 31}}
    {input 870 pipe_mshr_check_p2 {19 22}}
    {input 875 pipe_mshr_check_p2 {13}}
    {input 880 pipe_mshr_check_p2 {8 23-24 26}}
    {input 885 pipe_mshr_check_p2 {6-7 11-12 17 40}}
    {input 890 pipe_mshr_check_p2 {30}}
    {input 895 pipe_mshr_check_p2 {20 33}}
    {input 900 pipe_mshr_check_p2 {0-2}}
    {input 905 pipe_mshr_check_p2 {4 14}}
    {input 910 pipe_mshr_check_p2 {16 21}}
    {input 915 pipe_mshr_check_p2 {15 18 29 41}}
    {input 920 pipe_mshr_check_p2 {36}}
    {input 925 pipe_mshr_check_p2 {27}}
    {input 930 pipe_mshr_check_p2 {5 10}}
    {input 935 pipe_mshr_check_p2 {9 25 34}}
    {input 945 pipe_mshr_check_p2 {32 38}}
    {input 950 pipe_mshr_check_p2 {35}}
    {input 980 pipe_mshr_check_p2 {50}}
    {input 1235 pipe_mshr_check_p2 {49}}
    {input 920 pipe_mshr_cmd_p3 {17}}
    {input 960 pipe_mshr_cmd_p3 {38 46}}
    {input 965 pipe_mshr_cmd_p3 {32-37 39 41 43 45 47 49-50 55 57-58 60-68 70 72}}
    {input 970 pipe_mshr_cmd_p3 {40 42 44 48 51-54 56 59 69 71}}
    {input 975 pipe_mshr_cmd_p3 {31}}
    {input 985 pipe_mshr_cmd_p3 {30}}
    {input 1020 pipe_mshr_cmd_p3 {23-29}}
    {input 1030 pipe_mshr_cmd_p3 {0-4}}
    {input 1035 pipe_mshr_cmd_p3 {5-16}}
    {input 1195 pipe_mshr_cmd_p3 {73}}
    {input 1220 pipe_mshr_cmd_p3 {80}}
    {input 1230 pipe_mshr_cmd_p3 {74 78}}
    {input 1255 pipe_mshr_cmd_p3 {79}}
    {input 1260 pipe_mshr_cmd_p3 {77}}
    {input 1265 pipe_mshr_cmd_p3 {75}}
    {input 1270 pipe_mshr_cmd_p3 {76}}
    {input 1305 pipe_mshr_cmd_p3 {18}}
    {input 1320 pipe_mshr_cmd_p3 {21-22}}
    {input 1325 pipe_mshr_cmd_p3 {19}}
    {input 1330 pipe_mshr_cmd_p3 {20}}
    {input 405 pipe_mshr_lookup_p1 {6}}
    {input 410 pipe_mshr_lookup_p1 {0-5 7}}
    {input 420 pipe_mshr_lookup_p1 {52-53}}
    {input 435 pipe_mshr_lookup_p1 {50-51}}
    {input 440 pipe_mshr_lookup_p1 {54}}
    {input 470 pipe_mshr_lookup_p1 {9}}
    {input 480 pipe_mshr_lookup_p1 {8}}
    {input 495 pipe_mshr_lookup_p1 {24}}
    {input 500 pipe_mshr_lookup_p1 {26}}
    {input 505 pipe_mshr_lookup_p1 {47}}
    {input 510 pipe_mshr_lookup_p1 {11 13-14 22 28 30-31 42 44-46 48-49}}
    {input 515 pipe_mshr_lookup_p1 {10 12 17-21 23 29}}
    {input 520 pipe_mshr_lookup_p1 {16 25 27 32 35 37-38 40-41 43}}
    {input 525 pipe_mshr_lookup_p1 {15 34 39}}
    {input 530 pipe_mshr_lookup_p1 {33 36}}
    {input 675 pipe_mshr_lookup_p1 {55}}
    {input 1015 rsp_mshr_fill_freed {}}
  }
  sfl_partition_ctrl {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {1-2}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {output 1220 part_flags {94 126}}
    {output 1230 part_flags {19 40}}
    {output 1235 part_flags {16 27 31-32 55-56 82 90 98 102 106 114 122 130 138}}
    {output 1240 part_flags {24 35 51 67 86 110 118 134 142}}
    {output 1245 part_flags {17-18 23 26 29 42-43 53 59 65 75 83 91 99 107 115 123 131 139 145 149 155 157 161 163 169 171 173 181 185 187 195 197 201 203}}
    {output 1250 part_flags {22 25 30 33-34 38 48 72 87 95 103 111 119 127 135 143-144 146-147 152-154 160 162 165 168 170 177-180 184 200 202}}
    {output 1255 part_flags {28 36 44 46-47 60 68-69 71 79 176 186 192}}
    {output 1260 part_flags {20 39 41 54 63-64 76 148 166 172 174 193 196}}
    {output 1265 part_flags {45 49 52 57 61 73-74 80 84 88 92 96 104 108 151 158-159 175 190-191 194 205 207}}
    {output 1270 part_flags {21 37 50 66 70 77 81 85 89 93 97 100-101 105 109 112 116 120-121 124-125 128-129 132-133 136-137 140-141 150 156 164 167 183 188 199 204}}
    {output 1275 part_flags {62 78 113 117 182 206}}
    {output 1280 part_flags {189 198}}
    {output 1290 part_flags {58}}
    {output 1525 part_flags {4}}
    {output 1535 part_flags {6}}
    {output 1540 part_flags {7}}
    {output 1545 part_flags {0-3 5 8-15}}
    {output 1040 part_regs_misses {220 348 476}}
    {output 1045 part_regs_misses {17 92 145 209}}
    {output 1050 part_regs_misses {13 49 87 113 177 205 215 269 329 333 337 343 393 397 457 461 465 471}}
    {output 1055 part_regs_misses {9 41 45 73 81 93 105 109 124 137 141 169 173 201 221 233 252 265 297 349 361 365 380 425 429 477 508}}
    {output 1060 part_regs_misses {0 28 64 76-77 79 86 128 156 204 214 241 284 301 332 342 412 460 470 489}}
    {output 1065 part_regs_misses {5 24 32 68 82-83 119 133 152 160 192 196-197 213 216 224 237 247 261 280 324-325 338 341 344 369 375 389 407-408 452-453 463 466-467 469 472 493 497 504 509}}
    {output 1070 part_regs_misses {3 7 11 23 37 65 69 71 75 80 85 88 96 101 120 125 131 135 139 151 165 184 195 199 203 207-208 210-211 229 253 263 267 273 279 287 293 327 331 335-336 339 351 357 376 381 391 395 401 415 421 440 455 459 464 479 485 491 503}}
    {output 1075 part_regs_misses {29-31 35 39 56 60 63 67 94-95 99 103 107-108 118 127 157-159 163 167 171 188 191 193 222-223 227 231 235-236 239 246 248 255 276 285-286 295 299 312 316 318-319 321 340 350 359 363-364 374 382-383 404 413-414 423 427 444 446-447 449 468 478 487-488 492 495 501 511}}
    {output 1080 part_regs_misses {12 22 25 43 62 66 72 78 100 117 121 126 140 150 153 190 194 206 217 228 242-243 254 264 268 278 281 311 320 322 328 334 345 356 370 372-373 377 392 396 406 409 436 439 441 448 450 456 462 473 484 498 500 502 505 510}}
    {output 1085 part_regs_misses {4 8 15 18-19 21 40 57 89-90 104 111-112 114-115 132 136 143 146-147 149 168 183 185 200 218 225 232 240 245 260 271 274-275 277 296 308 317 323 346 360 367-368 371 388 399 402-403 405 424 433 451 474 496}}
    {output 1090 part_regs_misses {1 16 55 74 97 129 144 189 219 249 272 300 305 313 347 353 400 445 475 481 499}}
    {output 1095 part_regs_misses {42 44 48 53-54 61 98 110 172 182 202 212 226 234 238 257 266 298 303 310 330 352 354 366 384-385 394 428 438 454 458 480 482 494}}
    {output 1100 part_regs_misses {2 10 14 36 70 84 91 106 122 130 138 142 164 170 175 178-179 181 198 250 256 258 270 292 304 306-307 309 326 355 362 378 386 398 420 426 431 434-435 437 483}}
    {output 1105 part_regs_misses {26 33 47 50 123 154 161 176 259 282-283 289 379 387 410-411 432 490 506}}
    {output 1110 part_regs_misses {27 51 116 155 288 416-417 507}}
    {output 1115 part_regs_misses {6 20 34 102 134 148 162 174 230 244 251 262 290 302 358 390 418 430}}
    {output 1120 part_regs_misses {46 186 291 314 419 442-443 486}}
    {output 1125 part_regs_misses {58-59 187}}
    {output 1130 part_regs_misses {38 166 180 294 315 422}}
    {output 1135 part_regs_misses {52}}
    {output 1010 part_regs_occupancy {37}}
    {output 1015 part_regs_occupancy {41 85 134 149 213 245}}
    {output 1020 part_regs_occupancy {8 104 136 165 168}}
    {output 1025 part_regs_occupancy {21 36 39 52 69 166 176 184-185 229 246}}
    {output 1030 part_regs_occupancy {5 9 13 22 40 51 53 70 77 101 103 105 117 126 141 160 181-182 192 205 232 249}}
    {output 1035 part_regs_occupancy {32 44-45 68 80 88 93 97 100 116 118 120 125 152 164 189 197 200 216 230 248 252}}
    {output 1040 part_regs_occupancy {6 20 33 38 61 67 96 108 112 122 131 150 157 167 169 175 196 214 221 224-225 228 231 236 243-244 253}}
    {output 1045 part_regs_occupancy {19 54 57 64 71-73 76 98 102 115 133 137 162 172-174 195 198 206 211 215 226 247 254}}
    {output 1050 part_regs_occupancy {3 7 10 35 42-43 47 58 75 89-90 99 111 128 135 142 161 177 186 188 201-202 233 237 239}}
    {output 1055 part_regs_occupancy {0 24 26 29 46 48 55-56 60 62 78 86 106 109 119 121 151 156 178 183 187 218 222 242 250}}
    {output 1060 part_regs_occupancy {4 25 74 84 107 129 132 138 143 154 158 199 219 238}}
    {output 1065 part_regs_occupancy {12 14-15 23 30 34 59 63 82 87 94 113 127 147-148 153 170 179-180 191 203 220 235 241 255}}
    {output 1070 part_regs_occupancy {1-2 49-50 65-66 79 110 123-124 140 144 163 171 193 204 208 217 227 234 240 251}}
    {output 1075 part_regs_occupancy {28 81 83 146 190 194 209-210}}
    {output 1080 part_regs_occupancy {16 18 91 114 130 207 212}}
    {output 1085 part_regs_occupancy {11 17 31 95 139 145 159 223}}
    {output 1090 part_regs_occupancy {27 92}}
    {output 1100 part_regs_occupancy {155}}
    {output 1020 part_regs_selectors {109}}
    {output 1025 part_regs_selectors {9 29 39 49 69 89 119 129 149}}
    {output 1030 part_regs_selectors {19 59 79 99 139 159}}
    {output 1050 part_regs_selectors {1 21 102 140}}
    {output 1055 part_regs_selectors {20 25 30-31 60-61 65 71 100 145}}
    {output 1060 part_regs_selectors {41 62 85 101 105 142}}
    {output 1065 part_regs_selectors {6 11 22 46 51 64 72 86 116 126 146}}
    {output 1070 part_regs_selectors {16 26 32 36 56 66 75-76 96 106 108 115 122 133 136 148 156}}
    {output 1075 part_regs_selectors {3 5 13 23-24 28 35 43 45 53 63 68 70 73 83 103-104 110 112-113 123 125 141 143-144 150-153 155}}
    {output 1080 part_regs_selectors {2 33 40 42 74 80 82 84 93 111 114 120}}
    {output 1085 part_regs_selectors {4 12 81 118 121 132 158}}
    {output 1090 part_regs_selectors {0 15 34 38 48 50 55 78 88 95 124 128 135 154}}
    {output 1095 part_regs_selectors {8 44 52 90 92 130 147}}
    {output 1100 part_regs_selectors {10 14 27 67 107 131 134}}
    {output 1105 part_regs_selectors {18 58 98 138}}
    {output 1110 part_regs_selectors {54 77 87 91 94 117 127}}
    {output 1115 part_regs_selectors {7 37 157}}
    {output 1120 part_regs_selectors {47}}
    {output 1125 part_regs_selectors {97 137}}
    {output 1135 part_regs_selectors {17 57}}
    {input 670 pipe_part_update_p3 {37-39}}
    {input 675 pipe_part_update_p3 {40}}
    {input 680 pipe_part_update_p3 {47-50}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
    {input 1010 pipe_part_update_p3 {41-42 44}}
    {input 1015 pipe_part_update_p3 {43 45}}
    {input 1060 pipe_part_update_p3 {51}}
    {input 1065 pipe_part_update_p3 {46}}
    {input 1150 pipe_part_update_p3 {36}}
    {input 1210 pipe_part_update_p3 {16}}
    {input 1230 pipe_part_update_p3 {24}}
    {input 1235 pipe_part_update_p3 {18 21}}
    {input 1245 pipe_part_update_p3 {26 31}}
    {input 1250 pipe_part_update_p3 {19}}
    {input 1255 pipe_part_update_p3 {30}}
    {input 1265 pipe_part_update_p3 {25}}
    {input 1270 pipe_part_update_p3 {27}}
    {input 1275 pipe_part_update_p3 {17 29}}
    {input 1280 pipe_part_update_p3 {23 28}}
    {input 1285 pipe_part_update_p3 {20}}
    {input 1290 pipe_part_update_p3 {22}}
    {input 1300 pipe_part_update_p3 {15}}
    {input 1310 pipe_part_update_p3 {10}}
    {input 1330 pipe_part_update_p3 {3}}
    {input 1335 pipe_part_update_p3 {13}}
    {input 1340 pipe_part_update_p3 {4 11}}
    {input 1350 pipe_part_update_p3 {2}}
    {input 1355 pipe_part_update_p3 {7 14}}
    {input 1360 pipe_part_update_p3 {12}}
    {input 1365 pipe_part_update_p3 {0 6 8}}
    {input 1375 pipe_part_update_p3 {1 5}}
    {input 1385 pipe_part_update_p3 {9}}
  }
  sfl_predictor {
    {input 435 cfg_live {69-70}}
    {input 480 cfg_live {66}}
    {input 505 cfg_live {68}}
    {input 515 cfg_live {65}}
    {input 520 cfg_live {64}}
    {input 540 cfg_live {67}}
    {input 875 cfg_live {33 48-49 51}}
    {input 880 cfg_live {32 38 40-41 43 57-59}}
    {input 885 cfg_live {16 19 35 46 50 56}}
    {input 890 cfg_live {0-1 3 6 8-9 11 18 24-27}}
    {input 895 cfg_live {14 17}}
    {input 905 cfg_live {34 52-53}}
    {input 910 cfg_live {36-37 42 44-45 54-55 60-61 63}}
    {input 915 cfg_live {20-21 29 39 47 62}}
    {input 920 cfg_live {2 4-5 10 12-13 22-23 28 31}}
    {input 925 cfg_live {7 15 30}}
    {input 935 maint_pred_flush {2}}
    {input 965 maint_pred_flush {0-1}}
    {input 950 pipe_pred_lookup_p1 {4-6}}
    {input 960 pipe_pred_lookup_p1 {0-3}}
    {input 995 pipe_pred_lookup_p1 {7}}
    {input 1320 pipe_pred_lookup_p1 {10}}
    {input 1460 pipe_pred_lookup_p1 {8}}
    {input 1500 pipe_pred_lookup_p1 {9}}
    {output 925 pred_err_event {88}}
    {output 955 pred_err_event {32-39 41-42}}
    {output 960 pred_err_event {40}}
    {output 1015 pred_err_event {89}}
    {output 1020 pred_err_event {0-31 43-87}}
    {output 960 pred_init_done {}}
    {output 975 pred_maint_flush_done {}}
    {output 410 pred_pipe_row_p2 {0}}
    {output 415 pred_pipe_row_p2 {1-2}}
    {output 420 pred_pipe_row_p2 {7}}
    {output 425 pred_pipe_row_p2 {8-9}}
    {output 485 pred_pipe_row_p2 {3-6}}
    {output 490 pred_pipe_row_p2 {10-11}}
    {output 890 pred_pipe_row_p2 {12-13}}
    {output 1005 pred_sampler_train_ready {}}
    {output 1460 pred_srrip_force {}}
    {input 1350 regs_pred_force_clear {}}
    {input 1040 sampler_pred_train {18}}
    {input 1085 sampler_pred_train {7-12}}
    {input 1105 sampler_pred_train {13}}
    {input 1110 sampler_pred_train {17}}
    {input 1135 sampler_pred_train {14 16}}
    {input 1190 sampler_pred_train {0-6}}
    {input 1195 sampler_pred_train {15}}
  }
  sfl_regs {
    {input 915 err_regs_status {53 80}}
    {input 920 err_regs_status {109}}
    {input 925 err_regs_status {27 50 77 110 113-114}}
    {input 935 err_regs_status {7 23 106 112 116 128}}
    {input 940 err_regs_status {26 55 70 73 76 91 115 119 125}}
    {input 945 err_regs_status {3 9-10 69 81 129}}
    {input 950 err_regs_status {1 25 47 51 63 67 72 78}}
    {input 955 err_regs_status {0 11 45 54 64 68 74 82 89 105}}
    {input 960 err_regs_status {4 44 46 49 52 60-61 66 75 94 108}}
    {input 965 err_regs_status {8 36 58 84 87 92 98 103-104 121 127}}
    {input 970 err_regs_status {18-19 57 59 85-86 95 97 100 122-123}}
    {input 975 err_regs_status {12 14 28 32 38 62 83 96 130}}
    {input 980 err_regs_status {2 33 48 65 79 90 93 101 107 111 126 131}}
    {input 985 err_regs_status {6 16 20 22 29 34 71 88 117 124}}
    {input 990 err_regs_status {5 15 17 21 31 42 118}}
    {input 995 err_regs_status {13 30 56}}
    {input 1000 err_regs_status {37 120}}
    {input 1005 err_regs_status {24 40-41 43 99 102}}
    {input 1010 err_regs_status {35 39}}
    {input 375 maint_status {39}}
    {input 850 maint_status {27}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17 28}}
    {input 900 maint_status {3-5 13 21 25}}
    {input 905 maint_status {2}}
    {input 915 maint_status {30}}
    {input 925 maint_status {24}}
    {input 930 maint_status {22 26}}
    {input 935 maint_status {19-20 23}}
    {input 940 maint_status {29 33 37}}
    {input 945 maint_status {18 38}}
    {input 950 maint_status {34 36}}
    {input 955 maint_status {1 31-32}}
    {input 960 maint_status {35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 845 part_regs_misses {52}}
    {input 850 part_regs_misses {38 166 180 294 315 422}}
    {input 855 part_regs_misses {58 187}}
    {input 860 part_regs_misses {46 59 186 291 314 419 442-443 486}}
    {input 865 part_regs_misses {6 20 34 134 148 162 174 244 262 302 390 430}}
    {input 870 part_regs_misses {27 51 102 116 155 230 251 288 290 358 416-418}}
    {input 875 part_regs_misses {26 47 50 123 154 176 259 282-283 379 387 410-411 432 506-507}}
    {input 880 part_regs_misses {2 14 33 36 84 106 122 130 142 161 164 170 175 178-179 250 270 289 292 304 306-307 309 355 362 378 398 420 426 431 434-435 483 490}}
    {input 885 part_regs_misses {10 42 44 48 61 70 91 98 110 138 172 181-182 198 202 212 226 234 238 256-258 266 298 303 326 330 352 354 366 384-386 394 428 437-438 454 458 480 482 494}}
    {input 890 part_regs_misses {16 53-55 74 97 144 189 219 249 272 300 305 310 313 347 353 400 445 481 499}}
    {input 895 part_regs_misses {1 4 15 18-19 40 57 89-90 104 112 129 132 143 146-147 168 218 225 232 260 271 274-275 296 308 317 323 346 360 368 388 399 402-403 424 451 474-475 496}}
    {input 900 part_regs_misses {8 12 21-22 25 43 62 66 72 78 100 111 114-115 117 121 126 136 140 149-150 153 183 185 190 194 200 206 217 228 240 242-243 245 254 264 268 277-278 311 320 322 328 334 356 367 370-373 377 392 396 405-406 433 436 439 441 448 450 456 462 484 498 500 502 505}}
    {input 905 part_regs_misses {29-30 35 39 60 63 94 99 103 107-108 118 127 157-158 163 167 171 188 191 193 222-223 227 231 236 239 246 248 255 276 281 285-286 295 316 318-319 321 340 345 350 363-364 374 382-383 404 409 413-414 423 427 444 446-447 449 468 473 478 488 492 495 501 510-511}}
    {input 910 part_regs_misses {3 7 11 31 37 56 65 67 71 75 88 95 101 120 125 131 135 139 159 165 184 195 199 203 208 229 235 263 267 287 293 299 312 327 331 336 351 357 359 381 391 395 415 421 455 459 464 479 485 487 491 503}}
    {input 915 part_regs_misses {5 23-24 32 68-69 80 82-83 85 96 119 133 151-152 160 192 196-197 207 210-211 213 216 224 237 253 261 273 279-280 324-325 335 338-339 341 344 369 375-376 389 401 407-408 440 452-453 463 466-467 469 472 504 509}}
    {input 920 part_regs_misses {0 28 64 76-77 79 86 128 156 204 214 247 284 301 332 342 412 460 470 489 493 497}}
    {input 925 part_regs_misses {41 45 81 105 109 124 137 169 173 221 233 241 252 297 349 361 380 425 429 477 508}}
    {input 930 part_regs_misses {9 13 49 73 87 93 113 141 177 201 205 215 265 269 329 333 337 343 365 393 397 457 461 465 471}}
    {input 935 part_regs_misses {17 145 209}}
    {input 940 part_regs_misses {92 220 348 476}}
    {input 880 part_regs_occupancy {155}}
    {input 890 part_regs_occupancy {27}}
    {input 895 part_regs_occupancy {11 17 31 92 139 145 159 223}}
    {input 900 part_regs_occupancy {16 91 95 114 130 207}}
    {input 905 part_regs_occupancy {18 28 81 83 146 190 194 209-210 212}}
    {input 910 part_regs_occupancy {1-2 50 65-66 79 110 123-124 140 144 163 204 208 227 234 251}}
    {input 915 part_regs_occupancy {12 14-15 23 30 34 49 59 63 82 87 94 113 127 147-148 153 170-171 179 191 193 203 217 220 235 240-241 255}}
    {input 920 part_regs_occupancy {4 25 74 84 132 143 154 158 180 199 219}}
    {input 925 part_regs_occupancy {0 24 26 46 48 55-56 60 78 106-107 121 129 138 156 178 183 222 238 242}}
    {input 930 part_regs_occupancy {3 7 10 29 35 43 47 58 62 75 86 89-90 99 109 111 119 128 135 142 151 161 177 186-187 201 218 233 237 239 250}}
    {input 935 part_regs_occupancy {19 42 54 57 71-73 76 98 102 115 133 137 162 172-174 188 195 198 202 206 211 215 226 247 254}}
    {input 940 part_regs_occupancy {6 20 33 61 64 67 96 108 112 131 157 167 169 175 196 214 221 224-225 228 231 236 243-244 253}}
    {input 945 part_regs_occupancy {32 38 44-45 68 80 88 93 97 100 120 122 125 150 152 164 189 197 216 230 248 252}}
    {input 950 part_regs_occupancy {5 9 13 22 40 51 53 77 101 103 105 116 118 126 141 160 181 192 200 205 232 249}}
    {input 955 part_regs_occupancy {21 36 39 52 69-70 117 166 182 184-185 229 246}}
    {input 960 part_regs_occupancy {8 104 165 176}}
    {input 965 part_regs_occupancy {41 85 134 136 149 168 245}}
    {input 970 part_regs_occupancy {37 213}}
    {input 850 part_regs_selectors {17 57}}
    {input 855 part_regs_selectors {97 137}}
    {input 865 part_regs_selectors {37 47}}
    {input 870 part_regs_selectors {7 77 87 91 94 127 157}}
    {input 875 part_regs_selectors {18 54 58 98 117 138}}
    {input 880 part_regs_selectors {10 14 27 67 131 134}}
    {input 885 part_regs_selectors {44 52 107 147}}
    {input 890 part_regs_selectors {0 8 15 34 38 48 50 55 88 90 92 95 124 128 130 135 154}}
    {input 895 part_regs_selectors {4 12 78 81 118 132 158}}
    {input 900 part_regs_selectors {2 42 74 84 111 114 121}}
    {input 905 part_regs_selectors {3 5 13 23-24 33 40 43 45 53 63 68 70 73 80 82-83 93 104 110 112-113 120 125 141 143-144 150-153}}
    {input 910 part_regs_selectors {16 26 28 32 35-36 56 75-76 103 108 115 122-123 133 136 148 155-156}}
    {input 915 part_regs_selectors {6 11 22 46 51 64 66 72 86 96 106 116 126 146}}
    {input 920 part_regs_selectors {41 62 85 101 142}}
    {input 925 part_regs_selectors {20 25 30-31 60 65 71 105 145}}
    {input 930 part_regs_selectors {1 21 61 100 102 140}}
    {input 950 part_regs_selectors {59 79 139 159}}
    {input 955 part_regs_selectors {9 19 39 49 69 89 99 119 129}}
    {input 960 part_regs_selectors {29 109 149}}
    {input 1170 pipe_regs_commit_ack {}}
    {input 520 pred_srrip_force {}}
    {output 1045 regs_cfg {343}}
    {output 1060 regs_cfg {358}}
    {output 1075 regs_cfg {342 503}}
    {output 1080 regs_cfg {359 502 535}}
    {output 1085 regs_cfg {311 519}}
    {output 1090 regs_cfg {341 357 423 470-471 518 534}}
    {output 1095 regs_cfg {340 375 406 455 501}}
    {output 1100 regs_cfg {247 327}}
    {output 1105 regs_cfg {407}}
    {output 1110 regs_cfg {310 422 438-439 551}}
    {output 1115 regs_cfg {469 500}}
    {output 1120 regs_cfg {119 183 199 309 374}}
    {output 1125 regs_cfg {118 151 391 486}}
    {output 1130 regs_cfg {150 215 487}}
    {output 1135 regs_cfg {87 102 164 278-279 405 452}}
    {output 1140 regs_cfg {70 165 263}}
    {output 1145 regs_cfg {182 231 390 453 550}}
    {output 1150 regs_cfg {100-101 103 229 243 246 308 339 356 454 549 669}}
    {output 1155 regs_cfg {242 468 653}}
    {output 1160 regs_cfg {166-167 403-404 566 598 621 694 726}}
    {output 1165 regs_cfg {71 388 419-421 548 557 565 582 589 597 614 630 637 646 662 674 677 685 693 710 717 725 742 758 774 790 806}}
    {output 1170 regs_cfg {99 198 244 373 386-387 451 562 573 581 594 605 613 629 645 658 661 672 678 690 701 709 722 733 741 749 757 781 789}}
    {output 1175 regs_cfg {55 149 230 295 325-326 337-338 450 552 560 578 584 592 610 626 656 680 688 696 706 712 720 738 765 773 797 805}}
    {output 1180 regs_cfg {86 262 389 516-517 567-568 576 600 608 624 631 642 663-664 695 704 727-728 736 754 756 759 786 788 791}}
    {output 1185 regs_cfg {84-85 97-98 116-117 162 276-277 436-437 564 583 596 599 615 628 640 647-648 660 679 686 692 711 718 724 743 770 772 775 802 804 807}}
    {output 1190 regs_cfg {178 260 368 466-467 533 555 558 574 580 587 590 606 612 616 644 667 670 676 683 702 708 715 734 740 752 784}}
    {output 1195 regs_cfg {96 115 321 370-371 475 491 497-499 571 603 632 651 654 699 731 744 768 776 800}}
    {output 1200 regs_cfg {67 114 163 228 245 372 429 481 514 523 556 561 588 593 619-620 622 652 673 684 689 716 721 748 760 780 792}}
    {output 1205 regs_cfg {44 181 293 317 322-323 354-355 414 428 435 477-479 572 577 604 609 635-636 638 657 668 700 705 732 737 747 764 779 796}}
    {output 1210 regs_cfg {46 50 113 180 197 258 261 274-275 294 316 324 347 351 369 381 460-461 485 496 515 527-529 532 547 625 641 682 714 746 750 763 778 782 795}}
    {output 1215 regs_cfg {53 69 83 171 208 259 303 364 382-383 413 431 434 464-465 508 512-513 531 554 570 586 602 618 650 698 730 753 762 766 785 794 798}}
    {output 1220 regs_cfg {45 47-49 52 54 65 82 94 135 214 291 302 318 331 363 385 392-394 411 430 462-463 480 482 525-526 530 634 666 769 801}}
    {output 1225 regs_cfg {66 95 177 292 314-315 320 352-353 367 379 401 432 494-495 507 540 559 563 591 595 623 627 655 659 687 691 719 723 751 755 783 787}}
    {output 1230 regs_cfg {68 175 179 203 235 239 268-269 304 312-313 335-336 350 362 366 397-398 402 417-418 426-427 433 443 458 474 490 493 511 543 575 579 607 611 639 643 671 675 703 707 735 739 767 771 777 799 803}}
    {output 1235 regs_cfg {43 51 58 60 90 93 189 195 237-238 299 305-307 319 332 349 365 380 399-400 459 476 483-484 489 492 553 585 617 649 681 697 713 729 745 761 793}}
    {output 1240 regs_cfg {89 92 110 147-148 154 169 174 176 204 257 267 290 300-301 346 360 384 395-396 424-425 448-449 456-457 472-473 569 601 633 665}}
    {output 1245 regs_cfg {42 59 62-64 88 91 107 152-153 157 172-173 194 207 213 223 240-241 361 378 410 412 416 510 524 541-542}}
    {output 1250 regs_cfg {111 126 134 159 196 206 212 222 270-273 289 344-345 377 409 446-447 522 539}}
    {output 1255 regs_cfg {112 131 133 158 160-161 187 192-193 219 221 234 284 286-287 298 330 408 442 506 520-521}}
    {output 1260 regs_cfg {57 78 80-81 108-109 127 130 132 168 170 190-191 226-227 233 236 297 328 544 546}}
    {output 1265 regs_cfg {41 56 79 128 139 155 232 266 296 329 415 440-441 488 504-505 509 545}}
    {output 1270 regs_cfg {61 106 146 156 188 205 209 218 252 264 334 538}}
    {output 1275 regs_cfg {105 125 142 144 211 220 265 281 288 333 348 536-537}}
    {output 1280 regs_cfg {123-124 141 145 186 202 217 224-225 280 282 285 376 444-445}}
    {output 1285 regs_cfg {77 129 138 140}}
    {output 1290 regs_cfg {40 185 201 249 256}}
    {output 1295 regs_cfg {75 137 210 250}}
    {output 1300 regs_cfg {76 104 122 143 254 283}}
    {output 1305 regs_cfg {216}}
    {output 1310 regs_cfg {248}}
    {output 1315 regs_cfg {120-121 184 200 253 255}}
    {output 1320 regs_cfg {136 251}}
    {output 1325 regs_cfg {0}}
    {output 1330 regs_cfg {72-73}}
    {output 1335 regs_cfg {74}}
    {output 1365 regs_cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {output 1380 regs_cfg {8 12 16 20 24 28 32 34 36}}
    {output 1385 regs_cfg {10 14 18 22 26 30 38}}
    {output 1480 regs_cfg {1-2}}
    {output 1495 regs_cfg {7}}
    {output 1505 regs_cfg {6}}
    {output 1525 regs_cfg {5}}
    {output 1540 regs_cfg {4}}
    {output 1575 regs_cfg {3}}
    {output 1055 regs_cfg_live {15}}
    {output 1060 regs_cfg_live {4-5 7 10 12-13 22-23 28 30-31}}
    {output 1065 regs_cfg_live {2 20-21 29 47 62}}
    {output 1070 regs_cfg_live {36 39 42 44-45 54-55 60-61 63}}
    {output 1075 regs_cfg_live {34 37 52-53}}
    {output 1090 regs_cfg_live {0 3 6 8-9 11 14 17 25-27}}
    {output 1095 regs_cfg_live {1 16 18-19 24 35}}
    {output 1100 regs_cfg_live {38 40-41 43 46 50 56-58}}
    {output 1105 regs_cfg_live {32-33 48-49 51 59}}
    {output 1445 regs_cfg_live {67}}
    {output 1460 regs_cfg_live {64}}
    {output 1465 regs_cfg_live {65}}
    {output 1480 regs_cfg_live {68}}
    {output 1505 regs_cfg_live {66}}
    {output 1545 regs_cfg_live {69-70}}
    {output 790 regs_err_ctrl {20}}
    {output 810 regs_err_ctrl {21}}
    {output 815 regs_err_ctrl {16}}
    {output 820 regs_err_ctrl {23}}
    {output 825 regs_err_ctrl {18 24 26-28}}
    {output 830 regs_err_ctrl {22 25 29}}
    {output 850 regs_err_ctrl {30}}
    {output 860 regs_err_ctrl {19}}
    {output 990 regs_err_ctrl {0}}
    {output 995 regs_err_ctrl {14}}
    {output 1015 regs_err_ctrl {15}}
    {output 1105 regs_err_ctrl {3}}
    {output 1150 regs_err_ctrl {1 4 9-11}}
    {output 1160 regs_err_ctrl {6-7 12}}
    {output 1170 regs_err_ctrl {5 8}}
    {output 1190 regs_err_ctrl {2 13}}
    {output 1205 regs_err_ctrl {17}}
    {output 595 regs_maint_cmd {1}}
    {output 605 regs_maint_cmd {2-3}}
    {output 620 regs_maint_cmd {0}}
    {output 810 regs_maint_cmd {64}}
    {output 930 regs_maint_cmd {61}}
    {output 935 regs_maint_cmd {60 62}}
    {output 955 regs_maint_cmd {23 40-41}}
    {output 960 regs_maint_cmd {31 46 48-49 58-59 63}}
    {output 965 regs_maint_cmd {18-22 24-30 32-39 42-45 47 50-57}}
    {output 970 regs_maint_cmd {13}}
    {output 975 regs_maint_cmd {4-5 11 14-17}}
    {output 980 regs_maint_cmd {10 12}}
    {output 1135 regs_maint_cmd {8-9}}
    {output 1185 regs_maint_cmd {6}}
    {output 1195 regs_maint_cmd {7}}
    {output 1480 regs_pipe_commit_req {}}
    {output 630 regs_pred_force_clear {}}
    {input 950 sampler_regs_drops {14}}
    {input 955 sampler_regs_drops {7}}
    {input 960 sampler_regs_drops {9 20}}
    {input 965 sampler_regs_drops {10}}
    {input 975 sampler_regs_drops {15}}
    {input 980 sampler_regs_drops {5 11 19}}
    {input 985 sampler_regs_drops {4 16-17}}
    {input 990 sampler_regs_drops {6 8}}
    {input 995 sampler_regs_drops {1-2 25 27}}
    {input 1000 sampler_regs_drops {24 26}}
    {input 1005 sampler_regs_drops {3 12}}
    {input 1010 sampler_regs_drops {0}}
    {input 1015 sampler_regs_drops {21}}
    {input 1020 sampler_regs_drops {18 28 30-31}}
    {input 1025 sampler_regs_drops {13 23}}
    {input 1035 sampler_regs_drops {22}}
    {input 1040 sampler_regs_drops {29}}
  }
  sfl_sampler {
    {input 750 maint_sampler_rotate {}}
    {input 1040 pipe_sampler_access_p3 {4-6 9-34}}
    {input 1050 pipe_sampler_access_p3 {0-3 7}}
    {input 1060 pipe_sampler_access_p3 {35-44}}
    {input 1070 pipe_sampler_access_p3 {8}}
    {input 1075 pipe_sampler_access_p3 {52}}
    {input 1110 pipe_sampler_access_p3 {45-51}}
    {input 1565 pipe_sampler_access_p3 {53}}
    {input 980 pred_sampler_train_ready {}}
    {output 965 sampler_init_done {}}
    {output 785 sampler_pred_train {15}}
    {output 790 sampler_pred_train {0-6}}
    {output 845 sampler_pred_train {14 16}}
    {output 875 sampler_pred_train {13 17}}
    {output 900 sampler_pred_train {7-12}}
    {output 940 sampler_pred_train {18}}
    {output 945 sampler_regs_drops {29}}
    {output 950 sampler_regs_drops {22}}
    {output 955 sampler_regs_drops {13 23}}
    {output 960 sampler_regs_drops {28 30}}
    {output 965 sampler_regs_drops {18 31}}
    {output 970 sampler_regs_drops {0 21}}
    {output 975 sampler_regs_drops {3 12}}
    {output 980 sampler_regs_drops {24 26}}
    {output 985 sampler_regs_drops {2 25}}
    {output 990 sampler_regs_drops {1 6 8 27}}
    {output 995 sampler_regs_drops {4 16-17}}
    {output 1000 sampler_regs_drops {5 11 19}}
    {output 1005 sampler_regs_drops {15}}
    {output 1015 sampler_regs_drops {10}}
    {output 1020 sampler_regs_drops {9 20}}
    {output 1025 sampler_regs_drops {7}}
    {output 1030 sampler_regs_drops {14}}
  }
  sfl_stash_rsp {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {1-2}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 1010 data_rsp_push_p6 {0-533}}
    {input 915 data_rsp_push_valid_p6 {}}
    {input 955 mshr_rsp_fill_push {533}}
    {input 1015 mshr_rsp_fill_push {0-532}}
    {input 915 mshr_rsp_fill_push_valid {}}
    {input 1415 pipe_rsp_opcode_p0 {1}}
    {input 1420 pipe_rsp_opcode_p0 {2}}
    {input 1430 pipe_rsp_opcode_p0 {0}}
    {input 1410 pipe_rsp_partition_p0 {0-2}}
    {input 1415 pipe_rsp_partition_p0 {3}}
    {input 1550 pipe_rsp_slot_release_p3 {}}
    {input 1310 pipe_rsp_slot_reserve_p0 {}}
    {input 1015 pipe_stall {}}
    {output 940 rsp_err_event {87-88}}
    {output 960 rsp_err_event {85}}
    {output 1020 rsp_err_event {0-84 86}}
    {output 1045 rsp_err_event {89}}
    {output 1215 rsp_hit_slot_freed {}}
    {output 965 rsp_mshr_fill_freed {}}
    {output 1015 rsp_pipe_partition_p1 {3}}
    {output 1035 rsp_pipe_partition_p1 {2}}
    {output 1065 rsp_pipe_partition_p1 {1}}
    {output 1100 rsp_pipe_partition_p1 {0}}
    {output 1320 rsp_pipe_slot_available {}}
  }
  sfl_tag_pipe {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {1-2}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 320 data_pipe_stall_req {}}
    {input 600 ingress_pipe_op_p0 {144}}
    {input 625 ingress_pipe_op_p0 {145}}
    {input 720 ingress_pipe_op_p0 {56}}
    {input 725 ingress_pipe_op_p0 {57-58}}
    {input 730 ingress_pipe_op_p0 {12-18 20-26}}
    {input 735 ingress_pipe_op_p0 {27}}
    {input 740 ingress_pipe_op_p0 {19}}
    {input 765 ingress_pipe_op_p0 {4-10}}
    {input 775 ingress_pipe_op_p0 {11}}
    {input 810 ingress_pipe_op_p0 {94 102 104}}
    {input 815 ingress_pipe_op_p0 {99 108}}
    {input 820 ingress_pipe_op_p0 {97 101 106 109}}
    {input 825 ingress_pipe_op_p0 {95-96 98 100 103 105 107}}
    {input 855 ingress_pipe_op_p0 {138}}
    {input 870 ingress_pipe_op_p0 {78-80 111-114 116 120-125 133 135}}
    {input 875 ingress_pipe_op_p0 {117 134 137}}
    {input 880 ingress_pipe_op_p0 {81 115 128-130 132}}
    {input 885 ingress_pipe_op_p0 {110 118-119 126-127 131}}
    {input 895 ingress_pipe_op_p0 {136}}
    {input 1050 ingress_pipe_op_p0 {28-46 49-51}}
    {input 1055 ingress_pipe_op_p0 {139-141 143}}
    {input 1065 ingress_pipe_op_p0 {52}}
    {input 1070 ingress_pipe_op_p0 {47-48 53}}
    {input 1075 ingress_pipe_op_p0 {0-3}}
    {input 1085 ingress_pipe_op_p0 {55 142}}
    {input 1100 ingress_pipe_op_p0 {54}}
    {input 1130 ingress_pipe_op_p0 {69 71}}
    {input 1135 ingress_pipe_op_p0 {70}}
    {input 1140 ingress_pipe_op_p0 {75}}
    {input 1145 ingress_pipe_op_p0 {60 66-68 73-74 76-77 83-84 87-88 90 92}}
    {input 1150 ingress_pipe_op_p0 {59 72 89}}
    {input 1155 ingress_pipe_op_p0 {61-63 65 82 85-86 91 93}}
    {input 1180 ingress_pipe_op_p0 {64}}
    {input 355 ingress_pipe_stall_req {}}
    {input 350 ingress_pipe_starve {0 2 4 6-7 9-10}}
    {input 355 ingress_pipe_starve {1 3 8 12-13 16-23 26 28 30 33-34}}
    {input 360 ingress_pipe_starve {14-15 24-25 27 29 31}}
    {input 365 ingress_pipe_starve {32 35-36 72 74}}
    {input 370 ingress_pipe_starve {38-41 43-59 61-62 64-69 71}}
    {input 375 ingress_pipe_starve {42 60 63 73}}
    {input 385 ingress_pipe_starve {5 70}}
    {input 395 ingress_pipe_starve {11}}
    {input 405 ingress_pipe_starve {37}}
    {input 420 ingress_pipe_starve {75}}
    {input 375 maint_status {39}}
    {input 850 maint_status {27}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17 28}}
    {input 900 maint_status {3-5 13 21 25}}
    {input 905 maint_status {2}}
    {input 915 maint_status {30}}
    {input 925 maint_status {24}}
    {input 930 maint_status {22 26}}
    {input 935 maint_status {19-20 23}}
    {input 940 maint_status {29 33 37}}
    {input 945 maint_status {18 38}}
    {input 950 maint_status {34 36}}
    {input 955 maint_status {1 31-32}}
    {input 960 maint_status {35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 370 mshr_pipe_free_count {6}}
    {input 380 mshr_pipe_free_count {1-3}}
    {input 395 mshr_pipe_free_count {4-5}}
    {input 415 mshr_pipe_free_count {0}}
    {input 760 mshr_pipe_free_index {4}}
    {input 770 mshr_pipe_free_index {5}}
    {input 780 mshr_pipe_free_index {0}}
    {input 795 mshr_pipe_free_index {3}}
    {input 860 mshr_pipe_free_index {1-2}}
    {input 505 mshr_pipe_join_ok_p3 {}}
    {input 1355 mshr_pipe_lookup_p1 {16}}
    {input 1380 mshr_pipe_lookup_p1 {17}}
    {input 1400 mshr_pipe_lookup_p1 {18}}
    {input 1465 mshr_pipe_lookup_p1 {19}}
    {input 1510 mshr_pipe_lookup_p1 {21}}
    {input 1530 mshr_pipe_lookup_p1 {9 13-15}}
    {input 1535 mshr_pipe_lookup_p1 {0-1 3 5-8 10 12}}
    {input 1540 mshr_pipe_lookup_p1 {2 4 11}}
    {input 1545 mshr_pipe_lookup_p1 {20}}
    {input 1575 mshr_pipe_lookup_p1 {22}}
    {input 435 part_flags {0-3 5 8-15}}
    {input 440 part_flags {7}}
    {input 445 part_flags {6}}
    {input 455 part_flags {4}}
    {input 695 part_flags {58}}
    {input 705 part_flags {62 117 182 189 198 206}}
    {input 710 part_flags {21 50 66 70 78 81 85 93 97 101 109 112-113 116 120-121 124-125 128-129 132-133 136-137 140-141 156 164 167 183 188 199 204}}
    {input 715 part_flags {37 45 49 52 73-74 77 80 84 88-89 92 96 100 104-105 108 150-151 158-159 175 190-191 194 205 207}}
    {input 720 part_flags {39 41 54 57 61 63-64 148 166 172 174 193 196}}
    {input 725 part_flags {20 28 36 44 46-47 60 68 71 76 79 176 186 192}}
    {input 730 part_flags {22 34 38 48 69 87 103 111 119 127 146 152 154 162 165 168 170 179 200 202}}
    {input 735 part_flags {17-18 23 25-26 30 33 42-43 53 65 72 83 91 95 99 107 115 123 131 135 139 143-145 147 149 153 155 160-161 163 169 171 173 177-178 180-181 184-185 187 195 197 201 203}}
    {input 740 part_flags {24 29 51 59 67 75 86 118 157}}
    {input 745 part_flags {16 31 35 55-56 82 90 98 102 106 110 114 122 130 134 138 142}}
    {input 750 part_flags {19 27 32 40}}
    {input 760 part_flags {94 126}}
    {output 325 pipe_data_cmd_p3 {39-40}}
    {output 330 pipe_data_cmd_p3 {33-38}}
    {output 340 pipe_data_cmd_p3 {49-74}}
    {output 350 pipe_data_cmd_p3 {41-48}}
    {output 410 pipe_data_cmd_p3 {76}}
    {output 415 pipe_data_cmd_p3 {87}}
    {output 420 pipe_data_cmd_p3 {75}}
    {output 425 pipe_data_cmd_p3 {77-78}}
    {output 440 pipe_data_cmd_p3 {22 32}}
    {output 450 pipe_data_cmd_p3 {25 31}}
    {output 465 pipe_data_cmd_p3 {21}}
    {output 475 pipe_data_cmd_p3 {14 23}}
    {output 615 pipe_data_cmd_p3 {16}}
    {output 620 pipe_data_cmd_p3 {17}}
    {output 625 pipe_data_cmd_p3 {20}}
    {output 635 pipe_data_cmd_p3 {19}}
    {output 640 pipe_data_cmd_p3 {18}}
    {output 750 pipe_data_cmd_p3 {15}}
    {output 780 pipe_data_cmd_p3 {13}}
    {output 810 pipe_data_cmd_p3 {24}}
    {output 875 pipe_data_cmd_p3 {0}}
    {output 885 pipe_data_cmd_p3 {79-85}}
    {output 920 pipe_data_cmd_p3 {86}}
    {output 950 pipe_data_cmd_p3 {1-12 26-30}}
    {output 700 pipe_err_event {89}}
    {output 805 pipe_err_event {25-26}}
    {output 810 pipe_err_event {1-4}}
    {output 815 pipe_err_event {50}}
    {output 825 pipe_err_event {23-24}}
    {output 830 pipe_err_event {5}}
    {output 835 pipe_err_event {84}}
    {output 845 pipe_err_event {43-49 51-57 59-77}}
    {output 850 pipe_err_event {78-83}}
    {output 855 pipe_err_event {7 28-31}}
    {output 860 pipe_err_event {58 86}}
    {output 865 pipe_err_event {16-22 27 88}}
    {output 870 pipe_err_event {0}}
    {output 875 pipe_err_event {6}}
    {output 880 pipe_err_event {8-10}}
    {output 885 pipe_err_event {32-38}}
    {output 920 pipe_err_event {39}}
    {output 960 pipe_err_event {85}}
    {output 1020 pipe_err_event {11-15 40-42 87}}
    {output 1005 pipe_ingress_hold {}}
    {output 465 pipe_ingress_outcome_p3 {9}}
    {output 490 pipe_ingress_outcome_p3 {10}}
    {output 555 pipe_ingress_outcome_p3 {6}}
    {output 575 pipe_ingress_outcome_p3 {7-8}}
    {output 605 pipe_ingress_outcome_p3 {16}}
    {output 650 pipe_ingress_outcome_p3 {4}}
    {output 690 pipe_ingress_outcome_p3 {5}}
    {output 715 pipe_ingress_outcome_p3 {3}}
    {output 810 pipe_ingress_outcome_p3 {2}}
    {output 820 pipe_ingress_outcome_p3 {1}}
    {output 860 pipe_ingress_outcome_p3 {0}}
    {output 940 pipe_ingress_outcome_p3 {11-15}}
    {output 395 pipe_maint_outcome_p3 {7}}
    {output 450 pipe_maint_outcome_p3 {14}}
    {output 465 pipe_maint_outcome_p3 {17}}
    {output 475 pipe_maint_outcome_p3 {16}}
    {output 505 pipe_maint_outcome_p3 {0}}
    {output 520 pipe_maint_outcome_p3 {15}}
    {output 525 pipe_maint_outcome_p3 {8-13}}
    {output 560 pipe_maint_outcome_p3 {18}}
    {output 565 pipe_maint_outcome_p3 {2}}
    {output 570 pipe_maint_outcome_p3 {1}}
    {output 590 pipe_maint_outcome_p3 {3-5}}
    {output 600 pipe_maint_outcome_p3 {6}}
    {output 775 pipe_maint_outcome_p3 {19}}
    {output 750 pipe_mshr_check_p2 {49}}
    {output 1000 pipe_mshr_check_p2 {50}}
    {output 1030 pipe_mshr_check_p2 {35}}
    {output 1035 pipe_mshr_check_p2 {38}}
    {output 1040 pipe_mshr_check_p2 {32}}
    {output 1045 pipe_mshr_check_p2 {9 25 34}}
    {output 1050 pipe_mshr_check_p2 {5}}
    {output 1055 pipe_mshr_check_p2 {10 27}}
    {output 1060 pipe_mshr_check_p2 {36}}
    {output 1065 pipe_mshr_check_p2 {15 18 29 41}}
    {output 1070 pipe_mshr_check_p2 {16 21}}
    {output 1080 pipe_mshr_check_p2 {0 2 4 14}}
    {output 1085 pipe_mshr_check_p2 {1 20 33}}
    {output 1090 pipe_mshr_check_p2 {30}}
    {output 1095 pipe_mshr_check_p2 {6-7 12 40}}
    {output 1100 pipe_mshr_check_p2 {8 11 17 23-24 26}}
    {output 1105 pipe_mshr_check_p2 {13}}
    {output 1110 pipe_mshr_check_p2 {19 22}}
    {output 1115 pipe_mshr_check_p2 {3 31}}
    {output 1130 pipe_mshr_check_p2 {37}}
    {output 1135 pipe_mshr_check_p2 {28 42}}
    {output 1150 pipe_mshr_check_p2 {39 48}}
    {output 1185 pipe_mshr_check_p2 {44}}
    {output 1215 pipe_mshr_check_p2 {45-46}}
    {output 1220 pipe_mshr_check_p2 {43 47}}
    {output 650 pipe_mshr_cmd_p3 {20}}
    {output 655 pipe_mshr_cmd_p3 {19}}
    {output 660 pipe_mshr_cmd_p3 {21-22}}
    {output 680 pipe_mshr_cmd_p3 {18}}
    {output 715 pipe_mshr_cmd_p3 {75-76}}
    {output 725 pipe_mshr_cmd_p3 {77 79}}
    {output 750 pipe_mshr_cmd_p3 {74}}
    {output 755 pipe_mshr_cmd_p3 {78}}
    {output 760 pipe_mshr_cmd_p3 {80}}
    {output 785 pipe_mshr_cmd_p3 {73}}
    {output 945 pipe_mshr_cmd_p3 {5-16}}
    {output 950 pipe_mshr_cmd_p3 {0-4}}
    {output 960 pipe_mshr_cmd_p3 {23-29}}
    {output 995 pipe_mshr_cmd_p3 {30}}
    {output 1005 pipe_mshr_cmd_p3 {31}}
    {output 1010 pipe_mshr_cmd_p3 {52-53}}
    {output 1015 pipe_mshr_cmd_p3 {32-37 40 42 44 48 51 54 56 59 69 71-72}}
    {output 1020 pipe_mshr_cmd_p3 {38-39 41 43 45 47 49-50 55 57-58 60-68 70}}
    {output 1025 pipe_mshr_cmd_p3 {46}}
    {output 1060 pipe_mshr_cmd_p3 {17}}
    {output 1305 pipe_mshr_lookup_p1 {55}}
    {output 1450 pipe_mshr_lookup_p1 {36}}
    {output 1455 pipe_mshr_lookup_p1 {33-34 39}}
    {output 1460 pipe_mshr_lookup_p1 {15-16 25 27 32 35 37-38 40-41 43}}
    {output 1465 pipe_mshr_lookup_p1 {10 12 17-21 29}}
    {output 1470 pipe_mshr_lookup_p1 {11 13-14 22-23 28 30-31 42 45-46 48-49}}
    {output 1475 pipe_mshr_lookup_p1 {44 47}}
    {output 1480 pipe_mshr_lookup_p1 {26}}
    {output 1490 pipe_mshr_lookup_p1 {24}}
    {output 1505 pipe_mshr_lookup_p1 {8}}
    {output 1510 pipe_mshr_lookup_p1 {9}}
    {output 1540 pipe_mshr_lookup_p1 {54}}
    {output 1545 pipe_mshr_lookup_p1 {50}}
    {output 1550 pipe_mshr_lookup_p1 {51}}
    {output 1560 pipe_mshr_lookup_p1 {52-53}}
    {output 1570 pipe_mshr_lookup_p1 {1-4 7}}
    {output 1575 pipe_mshr_lookup_p1 {0 5-6}}
    {output 595 pipe_part_update_p3 {9}}
    {output 605 pipe_part_update_p3 {1 5}}
    {output 615 pipe_part_update_p3 {0 6 8}}
    {output 620 pipe_part_update_p3 {12}}
    {output 625 pipe_part_update_p3 {14}}
    {output 630 pipe_part_update_p3 {7}}
    {output 635 pipe_part_update_p3 {2}}
    {output 640 pipe_part_update_p3 {4 11}}
    {output 645 pipe_part_update_p3 {13}}
    {output 655 pipe_part_update_p3 {3}}
    {output 670 pipe_part_update_p3 {10}}
    {output 680 pipe_part_update_p3 {15}}
    {output 690 pipe_part_update_p3 {22}}
    {output 695 pipe_part_update_p3 {20}}
    {output 700 pipe_part_update_p3 {23 28}}
    {output 705 pipe_part_update_p3 {17 29}}
    {output 710 pipe_part_update_p3 {27}}
    {output 715 pipe_part_update_p3 {25}}
    {output 725 pipe_part_update_p3 {30}}
    {output 730 pipe_part_update_p3 {19}}
    {output 735 pipe_part_update_p3 {26 31}}
    {output 745 pipe_part_update_p3 {18 21}}
    {output 750 pipe_part_update_p3 {24}}
    {output 770 pipe_part_update_p3 {16}}
    {output 830 pipe_part_update_p3 {36}}
    {output 915 pipe_part_update_p3 {46}}
    {output 920 pipe_part_update_p3 {51}}
    {output 965 pipe_part_update_p3 {45}}
    {output 970 pipe_part_update_p3 {41-44}}
    {output 995 pipe_part_update_p3 {32 35}}
    {output 1005 pipe_part_update_p3 {33-34}}
    {output 1300 pipe_part_update_p3 {47 49-50}}
    {output 1305 pipe_part_update_p3 {48}}
    {output 1310 pipe_part_update_p3 {37-40}}
    {output 480 pipe_pred_lookup_p1 {9}}
    {output 520 pipe_pred_lookup_p1 {8}}
    {output 660 pipe_pred_lookup_p1 {10}}
    {output 985 pipe_pred_lookup_p1 {7}}
    {output 1020 pipe_pred_lookup_p1 {0-3}}
    {output 1030 pipe_pred_lookup_p1 {4-6}}
    {output 815 pipe_regs_commit_ack {}}
    {output 550 pipe_rsp_opcode_p0 {0}}
    {output 565 pipe_rsp_opcode_p0 {1-2}}
    {output 565 pipe_rsp_partition_p0 {3}}
    {output 570 pipe_rsp_partition_p0 {0-2}}
    {output 430 pipe_rsp_slot_release_p3 {}}
    {output 670 pipe_rsp_slot_reserve_p0 {}}
    {output 420 pipe_sampler_access_p3 {53}}
    {output 870 pipe_sampler_access_p3 {45-51}}
    {output 905 pipe_sampler_access_p3 {52}}
    {output 910 pipe_sampler_access_p3 {8}}
    {output 920 pipe_sampler_access_p3 {35-44}}
    {output 930 pipe_sampler_access_p3 {0-3 7}}
    {output 940 pipe_sampler_access_p3 {4-6 9-34}}
    {output 965 pipe_stall {}}
    {output 615 pipe_victim_req_p2 {195}}
    {output 655 pipe_victim_req_p2 {196}}
    {output 925 pipe_victim_req_p2 {197}}
    {output 1010 pipe_victim_req_p2 {202}}
    {output 1035 pipe_victim_req_p2 {184}}
    {output 1045 pipe_victim_req_p2 {191}}
    {output 1050 pipe_victim_req_p2 {181}}
    {output 1055 pipe_victim_req_p2 {188}}
    {output 1060 pipe_victim_req_p2 {6 176 189}}
    {output 1065 pipe_victim_req_p2 {5 190}}
    {output 1070 pipe_victim_req_p2 {8 187}}
    {output 1075 pipe_victim_req_p2 {14 179-180 182}}
    {output 1080 pipe_victim_req_p2 {2 186}}
    {output 1085 pipe_victim_req_p2 {10-11 13 178}}
    {output 1090 pipe_victim_req_p2 {0-1 3 12 15 40 185}}
    {output 1095 pipe_victim_req_p2 {9 29 59 77 183}}
    {output 1100 pipe_victim_req_p2 {4 64}}
    {output 1105 pipe_victim_req_p2 {7 34 58 65 70 76}}
    {output 1110 pipe_victim_req_p2 {22 35 41 46 82}}
    {output 1115 pipe_victim_req_p2 {52 88-89 94 177}}
    {output 1120 pipe_victim_req_p2 {32 47 53 71 83 101}}
    {output 1125 pipe_victim_req_p2 {28 44 95 98}}
    {output 1130 pipe_victim_req_p2 {16 23 62 80}}
    {output 1135 pipe_victim_req_p2 {106}}
    {output 1140 pipe_victim_req_p2 {17 26 38 50 68 104 107}}
    {output 1145 pipe_victim_req_p2 {110}}
    {output 1150 pipe_victim_req_p2 {56 74 79 86 100}}
    {output 1155 pipe_victim_req_p2 {30-31 33 42 97}}
    {output 1160 pipe_victim_req_p2 {20 39 43 45 48 51 60-61 63 78 81 92}}
    {output 1165 pipe_victim_req_p2 {36-37 49 66-67 69 108-109 111}}
    {output 1170 pipe_victim_req_p2 {96 99 102-103 105}}
    {output 1175 pipe_victim_req_p2 {18-19 21 24-25 27 55 72 75}}
    {output 1180 pipe_victim_req_p2 {54 57 73 85 90 93}}
    {output 1185 pipe_victim_req_p2 {84 87 91}}
    {output 1195 pipe_victim_req_p2 {154 194}}
    {output 1200 pipe_victim_req_p2 {134 162}}
    {output 1205 pipe_victim_req_p2 {146}}
    {output 1210 pipe_victim_req_p2 {114}}
    {output 1215 pipe_victim_req_p2 {161}}
    {output 1225 pipe_victim_req_p2 {121 126 133 145 147 153 163 170 174}}
    {output 1230 pipe_victim_req_p2 {135 144 169}}
    {output 1235 pipe_victim_req_p2 {137 150 171}}
    {output 1240 pipe_victim_req_p2 {122-123 132 155 165 175}}
    {output 1245 pipe_victim_req_p2 {118 125 127 138-139 160 164 173}}
    {output 1250 pipe_victim_req_p2 {113 141 143 149 166-168 192}}
    {output 1255 pipe_victim_req_p2 {142 152 172 193}}
    {output 1260 pipe_victim_req_p2 {112 115-116 124 129 131 151}}
    {output 1265 pipe_victim_req_p2 {117 119 136}}
    {output 1270 pipe_victim_req_p2 {159}}
    {output 1275 pipe_victim_req_p2 {120 148 157}}
    {output 1280 pipe_victim_req_p2 {128 158 200}}
    {output 1285 pipe_victim_req_p2 {130 140 156 199}}
    {output 1295 pipe_victim_req_p2 {198 201}}
    {output 510 pipe_wbb_alloc_p3 {13-14 16-40}}
    {output 520 pipe_wbb_alloc_p3 {8-12 15}}
    {output 525 pipe_wbb_alloc_p3 {41}}
    {output 535 pipe_wbb_alloc_p3 {1-2 4-6}}
    {output 550 pipe_wbb_alloc_p3 {0 3 7}}
    {output 670 pipe_wbb_alloc_p3 {54}}
    {output 740 pipe_wbb_alloc_p3 {53}}
    {output 785 pipe_wbb_alloc_p3 {48-49}}
    {output 800 pipe_wbb_alloc_p3 {52}}
    {output 815 pipe_wbb_alloc_p3 {43}}
    {output 820 pipe_wbb_alloc_p3 {50}}
    {output 825 pipe_wbb_alloc_p3 {51}}
    {output 830 pipe_wbb_alloc_p3 {42}}
    {output 850 pipe_wbb_alloc_p3 {44}}
    {output 860 pipe_wbb_alloc_p3 {46-47}}
    {output 865 pipe_wbb_alloc_p3 {45}}
    {output 435 pipe_wbb_lookup_p0 {3}}
    {output 440 pipe_wbb_lookup_p0 {1-2 4-6}}
    {output 445 pipe_wbb_lookup_p0 {0}}
    {output 470 pipe_wbb_lookup_p0 {7}}
    {output 555 pipe_wbb_lookup_p0 {50}}
    {output 560 pipe_wbb_lookup_p0 {9-12 14 17 19-21 24 29 32-33 40-42 44-46}}
    {output 565 pipe_wbb_lookup_p0 {13 15-16 18 22-23 25-26 28 30-31 34-39 43 48}}
    {output 570 pipe_wbb_lookup_p0 {8 27 47 49}}
    {input 1090 pred_pipe_row_p2 {12-13}}
    {input 1490 pred_pipe_row_p2 {10-11}}
    {input 1495 pred_pipe_row_p2 {3-6}}
    {input 1555 pred_pipe_row_p2 {8-9}}
    {input 1560 pred_pipe_row_p2 {7}}
    {input 1565 pred_pipe_row_p2 {1-2}}
    {input 1570 pred_pipe_row_p2 {0}}
    {input 520 pred_srrip_force {}}
    {input 500 regs_pipe_commit_req {}}
    {input 880 rsp_pipe_partition_p1 {0}}
    {input 915 rsp_pipe_partition_p1 {1}}
    {input 945 rsp_pipe_partition_p1 {2}}
    {input 965 rsp_pipe_partition_p1 {3}}
    {input 665 rsp_pipe_slot_available {}}
    {input 415 victim_pipe_result_p3 {4 14}}
    {input 420 victim_pipe_result_p3 {2 5 9-10 12 16-17 19}}
    {input 425 victim_pipe_result_p3 {13}}
    {input 435 victim_pipe_result_p3 {6-8 11 15 24}}
    {input 440 victim_pipe_result_p3 {18}}
    {input 580 victim_pipe_result_p3 {21}}
    {input 590 victim_pipe_result_p3 {22}}
    {input 595 victim_pipe_result_p3 {20 23}}
    {input 875 victim_pipe_result_p3 {0-1}}
    {input 1065 victim_pipe_result_p3 {3}}
    {input 510 wake {3-4 19-20 35-36 51-52}}
    {input 515 wake {12 28 44 60}}
    {input 520 wake {6-8 15-16 22-24 29 31-32 38-40 47-48 54-56 63-64}}
    {input 525 wake {5 13 21 37 45 53 61}}
    {input 530 wake {10 14 17-18 26 30 33-34 42 46 50 58 62 65-66}}
    {input 535 wake {9 11 25 27 41 43 49 57 59}}
    {input 620 wake {68}}
    {input 625 wake {72 76 80 84 120}}
    {input 630 wake {99-100 115-116}}
    {input 635 wake {70 83 86 88}}
    {input 640 wake {67 78 92 104 117 119 124}}
    {input 645 wake {69 71 77 79 85 87 101 103 111 118 125 127-128}}
    {input 650 wake {81 97 102 109 112-113 126}}
    {input 655 wake {73 75 89 93 95-96 105 110 121-123 129}}
    {input 660 wake {74 82 90 94 106 108 130}}
    {input 665 wake {91 107}}
    {input 685 wake {98 114}}
    {input 765 wake {0-1}}
    {input 960 wake {2}}
    {input 365 wbb_pipe_free {25}}
    {input 370 wbb_pipe_free {27}}
    {input 385 wbb_pipe_free {26}}
    {input 420 wbb_pipe_free {24}}
    {input 615 wbb_pipe_free {5}}
    {input 625 wbb_pipe_free {3-4}}
    {input 630 wbb_pipe_free {2}}
    {input 635 wbb_pipe_free {8}}
    {input 640 wbb_pipe_free {9}}
    {input 670 wbb_pipe_free {0 10}}
    {input 685 wbb_pipe_free {1 7}}
    {input 690 wbb_pipe_free {6}}
    {input 1060 wbb_pipe_free {14 23}}
    {input 1065 wbb_pipe_free {13 16-18 21-22}}
    {input 1070 wbb_pipe_free {12 15 19}}
    {input 1075 wbb_pipe_free {11}}
    {input 1080 wbb_pipe_free {20}}
    {input 1150 wbb_pipe_lookup_p1 {0}}
    {input 1180 wbb_pipe_lookup_p1 {1}}
    {input 1200 wbb_pipe_lookup_p1 {2}}
    {input 1250 wbb_pipe_lookup_p1 {3}}
    {input 1275 wbb_pipe_lookup_p1 {5}}
    {input 1280 wbb_pipe_lookup_p1 {4}}
    {input 1340 wbb_pipe_lookup_p1 {6}}
  }
  sfl_victim_sel {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {1-2}}
    {input 595 cfg {14}}
    {input 600 cfg {8 10 12 16 18 20 22 24 26 28 30 32 34 36 38}}
    {input 615 cfg {9 11 13 15 17 19 21 23 25 27 29 31 33 35 37 39}}
    {input 645 cfg {74}}
    {input 650 cfg {72-73}}
    {input 655 cfg {0}}
    {input 660 cfg {136}}
    {input 665 cfg {120-121 184 200 251 255}}
    {input 670 cfg {248 253}}
    {input 680 cfg {104 122 143 216 254 283}}
    {input 685 cfg {76 250}}
    {input 690 cfg {40 75 137 185 201 210}}
    {input 695 cfg {77 129 138 140 249 256}}
    {input 700 cfg {141 145 186 202 217 224-225 280 282 285 444-445}}
    {input 705 cfg {105 123-125 142 144 211 220 265 281 288 333 348 376 536-537}}
    {input 710 cfg {61 106 188 209 218 252 264 334 538}}
    {input 715 cfg {41 56 79 128 146 156 205 232 266 329 440 488 504-505 509}}
    {input 720 cfg {57 78 80-81 108-109 127 130 132 139 155 168 170 190-191 233 236 296-297 328 415 441 544-546}}
    {input 725 cfg {131 133 158 187 192-193 219 221 226-227 234 284 298 330 408 442 506 520-521}}
    {input 730 cfg {111-112 126 159-161 196 212 222 270 272-273 286-287 289 344 377 409 446}}
    {input 735 cfg {42 59 62-64 88 91 107 134 152 157 172-173 194 206-207 213 223 271 345 361 378 410 416 447 510 522 524 539 541-542}}
    {input 740 cfg {89 92 110 147-148 153-154 169 174 176 204 240-241 257 290 300 346 360 384 395-396 412 424-425 448-449 456 569 601 633 665}}
    {input 745 cfg {43 51 58 60 90 93 189 195 237 267 299 301 305-306 319 332 349 399-400 457 459 472-473 476 483 489 553 585 617 649 697 729 761 793}}
    {input 750 cfg {68 175 179 203 235 238-239 268-269 304 307 312 335-336 350 362 365-366 380 417-418 426-427 443 474 484 490 492 511 543 579 607 611 639 671 681 703 707 713 735 739 745 767 771 777 803}}
    {input 755 cfg {66 177 292 313-315 320 352-353 367 397-398 401-402 432-433 458 493-495 507 559 563 575 591 595 623 627 643 655 659 675 687 691 719 723 751 755 783 787 799}}
    {input 760 cfg {47-48 52 54 65 94-95 135 214 291 302 318 331 363 379 385 392-394 411 430 462-463 480 525 540 769 801}}
    {input 765 cfg {45 49 53 82 171 208 259 303 364 382-383 431 434 464-465 482 512 526 530-531 570 602 618 634 650 666 698 730 753 762 785 794}}
    {input 770 cfg {46 50 69 83 113 180 258 261 274-275 294 324 369 381 413 460-461 485 496 508 513 515 527-529 532 547 554 586 641 682 714 746 763 766 778 782 795 798}}
    {input 775 cfg {44 181 197 293 316-317 322 347 351 354-355 414 428 435 477 479 572 577 604 609 625 636 638 668 700 705 732 737 747 750 764 779 796}}
    {input 780 cfg {67 163 228 245 323 372 429 478 481 514 523 556 561 588 593 620 622 635 652 657 684 689 716 721 748 760 780 792}}
    {input 785 cfg {96 114-115 321 370 475 491 497-498 571 603 619 654 673 699 731 744 768 776 800}}
    {input 790 cfg {178 260 368 371 466-467 499 533 555 574 580 587 606 612 632 644 651 670 676 683 702 715 734 752 784}}
    {input 795 cfg {84 97-98 116-117 162 276-277 436 558 564 583 590 596 615-616 628 640 647 660 667 679 686 692 708 711 718 740 743 770 772 775 802 804 807}}
    {input 800 cfg {85-86 262 437 516-517 567-568 576 599-600 608 624 631 642 648 663 695 704 724 727 736 754 756 759 786 788 791}}
    {input 805 cfg {149 230 295 325-326 337-338 389 552 560 584 592 626 656 664 688 696 720 728 765 773 797 805}}
    {input 810 cfg {55 198 244 373 386 450-451 562 573 578 581 594 605 610 613 645 658 672 680 701 706 709 712 733 738 741 749 757 781 789}}
    {input 815 cfg {99 387-388 419-420 548 557 565 582 589 597 614 629 637 646 661 674 678 685 690 693 710 717 722 725 742 774 806}}
    {input 820 cfg {71 166-167 403-404 421 566 598 621 630 662 677 694 726 758 790}}
    {input 825 cfg {242 468 653}}
    {input 830 cfg {100-101 103 229 243 308 339 356 454 669}}
    {input 835 cfg {182 231 246 390 453 549-550}}
    {input 840 cfg {165 263}}
    {input 845 cfg {70 87 102 278-279 452}}
    {input 850 cfg {150 164 215 405 487}}
    {input 855 cfg {118 151 391 486}}
    {input 860 cfg {119 309 374}}
    {input 865 cfg {183 199 469 500}}
    {input 870 cfg {310 422 438 551}}
    {input 875 cfg {407 439}}
    {input 880 cfg {247 327}}
    {input 885 cfg {340 375 406 455}}
    {input 890 cfg {341 357 470-471 501 534}}
    {input 895 cfg {311 423 518-519}}
    {input 900 cfg {359 502 535}}
    {input 905 cfg {342 503}}
    {input 925 cfg {358}}
    {input 940 cfg {343}}
    {input 435 part_flags {0-3 5 8-15}}
    {input 440 part_flags {7}}
    {input 445 part_flags {6}}
    {input 455 part_flags {4}}
    {input 695 part_flags {58}}
    {input 705 part_flags {62 117 182 189 198 206}}
    {input 710 part_flags {21 50 66 70 78 81 85 93 97 101 109 112-113 116 120-121 124-125 128-129 132-133 136-137 140-141 156 164 167 183 188 199 204}}
    {input 715 part_flags {37 45 49 52 73-74 77 80 84 88-89 92 96 100 104-105 108 150-151 158-159 175 190-191 194 205 207}}
    {input 720 part_flags {39 41 54 57 61 63-64 148 166 172 174 193 196}}
    {input 725 part_flags {20 28 36 44 46-47 60 68 71 76 79 176 186 192}}
    {input 730 part_flags {22 34 38 48 69 87 103 111 119 127 146 152 154 162 165 168 170 179 200 202}}
    {input 735 part_flags {17-18 23 25-26 30 33 42-43 53 65 72 83 91 95 99 107 115 123 131 135 139 143-145 147 149 153 155 160-161 163 169 171 173 177-178 180-181 184-185 187 195 197 201 203}}
    {input 740 part_flags {24 29 51 59 67 75 86 118 157}}
    {input 745 part_flags {16 31 35 55-56 82 90 98 102 106 110 114 122 130 134 138 142}}
    {input 750 part_flags {19 27 32 40}}
    {input 760 part_flags {94 126}}
    {input 670 pipe_part_update_p3 {37-39}}
    {input 675 pipe_part_update_p3 {40}}
    {input 680 pipe_part_update_p3 {47-50}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
    {input 1010 pipe_part_update_p3 {41-42 44}}
    {input 1015 pipe_part_update_p3 {43 45}}
    {input 1060 pipe_part_update_p3 {51}}
    {input 1065 pipe_part_update_p3 {46}}
    {input 1150 pipe_part_update_p3 {36}}
    {input 1210 pipe_part_update_p3 {16}}
    {input 1230 pipe_part_update_p3 {24}}
    {input 1235 pipe_part_update_p3 {18 21}}
    {input 1245 pipe_part_update_p3 {26 31}}
    {input 1250 pipe_part_update_p3 {19}}
    {input 1255 pipe_part_update_p3 {30}}
    {input 1265 pipe_part_update_p3 {25}}
    {input 1270 pipe_part_update_p3 {27}}
    {input 1275 pipe_part_update_p3 {17 29}}
    {input 1280 pipe_part_update_p3 {23 28}}
    {input 1285 pipe_part_update_p3 {20}}
    {input 1290 pipe_part_update_p3 {22}}
    {input 1300 pipe_part_update_p3 {15}}
    {input 1310 pipe_part_update_p3 {10}}
    {input 1330 pipe_part_update_p3 {3}}
    {input 1335 pipe_part_update_p3 {13}}
    {input 1340 pipe_part_update_p3 {4 11}}
    {input 1350 pipe_part_update_p3 {2}}
    {input 1355 pipe_part_update_p3 {7 14}}
    {input 1360 pipe_part_update_p3 {12}}
    {input 1365 pipe_part_update_p3 {0 6 8}}
    {input 1375 pipe_part_update_p3 {1 5}}
    {input 1385 pipe_part_update_p3 {9}}
    {input 1015 pipe_stall {}}
    {input 685 pipe_victim_req_p2 {198 201}}
    {input 695 pipe_victim_req_p2 {130 140 156}}
    {input 700 pipe_victim_req_p2 {128 158 199-200}}
    {input 705 pipe_victim_req_p2 {120 148}}
    {input 710 pipe_victim_req_p2 {157 159}}
    {input 715 pipe_victim_req_p2 {117 119}}
    {input 720 pipe_victim_req_p2 {116 129 131 136}}
    {input 725 pipe_victim_req_p2 {112 115 124 151-152 172 193}}
    {input 730 pipe_victim_req_p2 {142-143 149 166-168 192}}
    {input 735 pipe_victim_req_p2 {113 125 138 141 160 164 173}}
    {input 740 pipe_victim_req_p2 {118 122-123 127 132 139 155 165 175}}
    {input 745 pipe_victim_req_p2 {137 150 171}}
    {input 750 pipe_victim_req_p2 {144 169}}
    {input 755 pipe_victim_req_p2 {121 126 133 135 147 163 170 174}}
    {input 760 pipe_victim_req_p2 {145 153}}
    {input 765 pipe_victim_req_p2 {161}}
    {input 770 pipe_victim_req_p2 {114}}
    {input 775 pipe_victim_req_p2 {146}}
    {input 780 pipe_victim_req_p2 {134 162}}
    {input 785 pipe_victim_req_p2 {154 194}}
    {input 795 pipe_victim_req_p2 {84 87 91}}
    {input 800 pipe_victim_req_p2 {54 57 90 93}}
    {input 805 pipe_victim_req_p2 {18 21 25 27 55 72-73 85}}
    {input 810 pipe_victim_req_p2 {19 24 75 96 99 103 105}}
    {input 815 pipe_victim_req_p2 {37 49 66-67 69 102 108-109 111}}
    {input 820 pipe_victim_req_p2 {20 36 39 43 45 48 51 60 63 78 81 92}}
    {input 825 pipe_victim_req_p2 {30-31 33 42 61 97}}
    {input 830 pipe_victim_req_p2 {56 74 79 86 100}}
    {input 840 pipe_victim_req_p2 {17 26 38 68 107 110}}
    {input 845 pipe_victim_req_p2 {50 104 106}}
    {input 850 pipe_victim_req_p2 {16 62}}
    {input 855 pipe_victim_req_p2 {23 28 44 80 95}}
    {input 860 pipe_victim_req_p2 {32 47 71 83 98 101}}
    {input 865 pipe_victim_req_p2 {52-53 94 177}}
    {input 870 pipe_victim_req_p2 {22 35 41 46 82 88-89}}
    {input 875 pipe_victim_req_p2 {7 34 58 65 76}}
    {input 880 pipe_victim_req_p2 {4 64 70}}
    {input 885 pipe_victim_req_p2 {29 59 77 183}}
    {input 890 pipe_victim_req_p2 {0-1 3 9 12 40 185}}
    {input 895 pipe_victim_req_p2 {10 13 15}}
    {input 900 pipe_victim_req_p2 {11 178 186}}
    {input 905 pipe_victim_req_p2 {2 14 179-180 182}}
    {input 910 pipe_victim_req_p2 {8 187}}
    {input 915 pipe_victim_req_p2 {5 190}}
    {input 920 pipe_victim_req_p2 {6 176 189}}
    {input 930 pipe_victim_req_p2 {188}}
    {input 935 pipe_victim_req_p2 {181 191}}
    {input 945 pipe_victim_req_p2 {184}}
    {input 970 pipe_victim_req_p2 {202}}
    {input 1055 pipe_victim_req_p2 {197}}
    {input 1330 pipe_victim_req_p2 {196}}
    {input 1365 pipe_victim_req_p2 {195}}
    {output 915 victim_pipe_result_p3 {3}}
    {output 1105 victim_pipe_result_p3 {0-1}}
    {output 1385 victim_pipe_result_p3 {20 23}}
    {output 1395 victim_pipe_result_p3 {22}}
    {output 1400 victim_pipe_result_p3 {21}}
    {output 1540 victim_pipe_result_p3 {18}}
    {output 1545 victim_pipe_result_p3 {6-7 11 15}}
    {output 1550 victim_pipe_result_p3 {8 24}}
    {output 1555 victim_pipe_result_p3 {13}}
    {output 1560 victim_pipe_result_p3 {2 5 9-10 16-17 19}}
    {output 1565 victim_pipe_result_p3 {4 12 14}}
  }
  sfl_wbb {
    {input 1150 axi_wbb_write_req_ready {}}
    {input 730 axi_wbb_write_rsp {5}}
    {input 735 axi_wbb_write_rsp {1-3}}
    {input 750 axi_wbb_write_rsp {4 6}}
    {input 955 axi_wbb_write_rsp {0}}
    {input 775 axi_wbb_write_rsp_valid {}}
    {input 675 data_wbb_data_p6 {584}}
    {input 700 data_wbb_data_p6 {585}}
    {input 745 data_wbb_data_p6 {586-587}}
    {input 765 data_wbb_data_p6 {589}}
    {input 810 data_wbb_data_p6 {588}}
    {input 1010 data_wbb_data_p6 {0-583}}
    {input 1015 pipe_stall {}}
    {input 1120 pipe_wbb_alloc_p3 {45-47}}
    {input 1130 pipe_wbb_alloc_p3 {44}}
    {input 1150 pipe_wbb_alloc_p3 {42}}
    {input 1155 pipe_wbb_alloc_p3 {51}}
    {input 1160 pipe_wbb_alloc_p3 {50}}
    {input 1165 pipe_wbb_alloc_p3 {43}}
    {input 1185 pipe_wbb_alloc_p3 {52}}
    {input 1195 pipe_wbb_alloc_p3 {48-49}}
    {input 1245 pipe_wbb_alloc_p3 {53}}
    {input 1310 pipe_wbb_alloc_p3 {54}}
    {input 1430 pipe_wbb_alloc_p3 {0 3 7}}
    {input 1445 pipe_wbb_alloc_p3 {1-2 4-6}}
    {input 1455 pipe_wbb_alloc_p3 {41}}
    {input 1465 pipe_wbb_alloc_p3 {8-12 15}}
    {input 1470 pipe_wbb_alloc_p3 {13-14 16-40}}
    {input 1415 pipe_wbb_lookup_p0 {8 13 15-16 18 22-23 25-28 30-31 34-39 47-49}}
    {input 1420 pipe_wbb_lookup_p0 {9-12 14 17 19-21 24 29 32-33 40-46}}
    {input 1430 pipe_wbb_lookup_p0 {50}}
    {input 1510 pipe_wbb_lookup_p0 {7}}
    {input 1535 pipe_wbb_lookup_p0 {0}}
    {input 1540 pipe_wbb_lookup_p0 {1-2 5}}
    {input 1545 pipe_wbb_lookup_p0 {3-4 6}}
    {output 1215 wbb_any_free {}}
    {output 1020 wbb_axi_write_req {630-631}}
    {output 1025 wbb_axi_write_req {626-629}}
    {output 1180 wbb_axi_write_req {0-583}}
    {output 1220 wbb_axi_write_req {584-625}}
    {output 1465 wbb_axi_write_req_valid {}}
    {output 900 wbb_pipe_free {20}}
    {output 910 wbb_pipe_free {11-12 15 19}}
    {output 915 wbb_pipe_free {13 16 18}}
    {output 920 wbb_pipe_free {14 17 21-23}}
    {output 1290 wbb_pipe_free {6}}
    {output 1295 wbb_pipe_free {1}}
    {output 1300 wbb_pipe_free {7}}
    {output 1315 wbb_pipe_free {0 10}}
    {output 1340 wbb_pipe_free {9}}
    {output 1350 wbb_pipe_free {8}}
    {output 1355 wbb_pipe_free {2-4}}
    {output 1365 wbb_pipe_free {5}}
    {output 1560 wbb_pipe_free {24}}
    {output 1600 wbb_pipe_free {26}}
    {output 1610 wbb_pipe_free {27}}
    {output 1615 wbb_pipe_free {25}}
    {output 640 wbb_pipe_lookup_p1 {6}}
    {output 700 wbb_pipe_lookup_p1 {4}}
    {output 705 wbb_pipe_lookup_p1 {5}}
    {output 730 wbb_pipe_lookup_p1 {3}}
    {output 780 wbb_pipe_lookup_p1 {2}}
    {output 800 wbb_pipe_lookup_p1 {1}}
    {output 830 wbb_pipe_lookup_p1 {0}}
    {output 950 wbb_tracker_busy {31 56}}
    {output 955 wbb_tracker_busy {5 7 12-14 28 36-37 49 53}}
    {output 965 wbb_tracker_busy {0-4 6 8-11 15-27 29-30 32-35 38-48 50-52 54-55 57-63}}
    {output 1040 wbb_tracker_error {8 17 54}}
    {output 1045 wbb_tracker_error {1 4 7 10 15-16 18 26 30 32-33 35 39 42-43 49 51 55-56 61}}
    {output 1050 wbb_tracker_error {6 21 24-25 34 53 58}}
    {output 1060 wbb_tracker_error {2 62}}
    {output 1065 wbb_tracker_error {3 5 12-14 20 23 27-29 36-38 41 45-46 48 52 59 63}}
    {output 1070 wbb_tracker_error {0 9 11 19 22 31 40 44 47 50 57 60}}
    {output 1445 wbb_tracker_freed {6 8 24 40 56}}
    {output 1450 wbb_tracker_freed {7 14-15 22-23 30-31 38-39 46-47 54-55 59 62-63}}
    {output 1455 wbb_tracker_freed {2 11 18 27 43 50}}
    {output 1460 wbb_tracker_freed {3-5 10 12-13 19-21 26 28-29 34-37 42 44-45 51-53 58 60-61}}
    {output 1465 wbb_tracker_freed {9 25 41 57}}
    {output 1470 wbb_tracker_freed {0-1 16-17 32-33 48-49}}
  }
}
# END GENERATED BUDGETS

# PART BUDGETS
# The parts of a large unit, each laid out as its own top, get a generated
# block per unit here (make pnr-part-budgets).
set part_port_budgets {}
# BEGIN GENERATED PART BUDGETS sfl_mshr
# Written by syn/port_budget.py --parent sfl_mshr from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_fill_engine {
  {input 845 axi_mshr_read_rsp {522}}
  {input 880 axi_mshr_read_rsp {521}}
  {input 910 axi_mshr_read_rsp {524}}
  {input 925 axi_mshr_read_rsp {525}}
  {input 950 axi_mshr_read_rsp {523}}
  {input 975 axi_mshr_read_rsp {526}}
  {input 1135 axi_mshr_read_rsp {0 520}}
  {input 1165 axi_mshr_read_rsp {1-349 450-519}}
  {input 1170 axi_mshr_read_rsp {350-449}}
  {input 650 axi_mshr_read_rsp_valid {}}
  {input 870 data_mshr_fill_ready {}}
  {output 1045 fill_table_release_f5 {4-5}}
  {output 1055 fill_table_release_f5 {0-2}}
  {output 1060 fill_table_release_f5 {6}}
  {output 1065 fill_table_release_f5 {3}}
  {output 575 fill_table_write_f3 {6}}
  {output 1055 fill_table_write_f3 {0}}
  {output 1060 fill_table_write_f3 {3}}
  {output 1065 fill_table_write_f3 {2}}
  {output 1070 fill_table_write_f3 {4}}
  {output 1075 fill_table_write_f3 {1 5}}
  {output 395 fill_target_load_f1 {}}
  {output 440 fill_target_read_addr_f0 {5}}
  {output 450 fill_target_read_addr_f0 {6 8}}
  {output 460 fill_target_read_addr_f0 {3}}
  {output 470 fill_target_read_addr_f0 {7}}
  {output 475 fill_target_read_addr_f0 {4}}
  {output 570 fill_target_read_addr_f0 {0-2}}
  {output 365 fill_target_read_en_f0 {}}
  {output 310 fill_target_wdb_room_f1 {}}
  {input 810 ingress_mshr_wdb_grant {}}
  {input 710 ingress_wdb_rdata {16-19}}
  {input 720 ingress_wdb_rdata {66-67 70-71}}
  {input 725 ingress_wdb_rdata {64-65 68-69}}
  {input 730 ingress_wdb_rdata {8-9 12-13 20 22-23 26-27 30-31 34-35 38-39 42-43 46-47 50-51 54-55 58-59 62-63}}
  {input 735 ingress_wdb_rdata {10-11 14-15 21 24-25 28-29 32-33 36-37 40-41 44-45 48-49 52-53 56-57 60-61}}
  {input 745 ingress_wdb_rdata {7}}
  {input 755 ingress_wdb_rdata {0-6 72-583}}
  {output 460 mshr_axi_read_rsp_ready {}}
  {output 1105 mshr_data_fill {524-531}}
  {output 1175 mshr_data_fill {3}}
  {output 1205 mshr_data_fill {333}}
  {output 1215 mshr_data_fill {271}}
  {output 1225 mshr_data_fill {6 361}}
  {output 1230 mshr_data_fill {0 8 67 371 386}}
  {output 1235 mshr_data_fill {5 332 377 467}}
  {output 1240 mshr_data_fill {177 329-330 367 369 379}}
  {output 1245 mshr_data_fill {268}}
  {output 1250 mshr_data_fill {1-2 4 7 347 475}}
  {output 1255 mshr_data_fill {76 84 114 169 282 293 305 324 351 378 410 418 474}}
  {output 1260 mshr_data_fill {10 19 78 143 171 221 265 275 307 321 328 334-335 340 348 357-359 363 365-366 372 388 404 441 468 476 489}}
  {output 1265 mshr_data_fill {14 27 58 124 196 203 301 331 336-337 342 373 426 459 497 505 509}}
  {output 1270 mshr_data_fill {382}}
  {output 1275 mshr_data_fill {36-37 65-66 131 179 257 310 327 346 360 447 513}}
  {output 1280 mshr_data_fill {9 13 41 49 57 79-80 85 106 118 129 137-138 141 154 168 180 191 197 217 226 243 249 259-260 276 278 283-284 299 309 325 339 341 344-345 349 354-356 362 364 370 374 380 385 387 389 391 412 425 433 449-450 473 477 491 495 498 510 514}}
  {output 1285 mshr_data_fill {12 15 20 22 26 32 53 60 68 74-75 77 105 110 113 125 132 136 146-147 155 170 185 190 199-201 204-205 207 212 218 233 235 241 256 267 269-270 272-273 280 290-291 297 303 315 317 338 343 353 368 381 383 390 399 406 421 428 437 448 451-452 460 472 480 487-488 490 499 501 506 516}}
  {output 1290 mshr_data_fill {16 46 61 96 181 222 248 350 352 375-376 408 456}}
  {output 1295 mshr_data_fill {384}}
  {output 1300 mshr_data_fill {39 43-45 51 72-73 95 98 115 121 123 127-128 130 135 140 150 173-174 183-184 193 195 211 229 246 261 263 266 277 279 323 397 435 443 462 470 482 507}}
  {output 1305 mshr_data_fill {11 21 23 30 33-35 38 40 42 50 52 55 59 64 69-71 81-83 86-87 89-91 93-94 101-102 107-108 111 119 122 134 142 144-145 151-152 158 160 162-167 175-176 178 189 192 194 198 202 208-209 213-215 220 230-231 234 237-239 247 251 255 258 262 264 274 285-287 289 292 294 300 302 311 314 318-320 322 326 393-394 402-403 405 407 413 417 419 422 427 429 432 436 438 440 445-446 453 455 457 461 464 466 478-479 483-486 492 494 500 504 508 511-512 515 517 519}}
  {output 1310 mshr_data_fill {17-18 24-25 28-29 31 47 54 56 62-63 88 92 97 99-100 103-104 109 112 116-117 120 126 133 139 148-149 153 156-157 159 161 172 182 186-188 206 210 216 219 223 225 227-228 232 236 240 242 244-245 250 253-254 281 288 295-296 298 304 306 312-313 316 392 395-396 398 400-401 411 414-416 420 423-424 430-431 434 439 442 444 454 458 463 465 471 481 493 502-503 518}}
  {output 1315 mshr_data_fill {48 224 252 308 409 469 496}}
  {output 1555 mshr_data_fill {532}}
  {output 1600 mshr_data_fill {523}}
  {output 1605 mshr_data_fill {521}}
  {output 1610 mshr_data_fill {522}}
  {output 1620 mshr_data_fill {520}}
  {output 1295 mshr_freed {31 47}}
  {output 1315 mshr_freed {24}}
  {output 1320 mshr_freed {7 15 23 27 39-41 63}}
  {output 1325 mshr_freed {6 8 22 26 28-29 38 43 54-56}}
  {output 1330 mshr_freed {14 30 35 42 45-46 59 62}}
  {output 1335 mshr_freed {2 34 44 51 58 60-61}}
  {output 1340 mshr_freed {4 10-12 18 20 25 36 50 52 57}}
  {output 1345 mshr_freed {0 3 16 19 21 37}}
  {output 1350 mshr_freed {32 48-49}}
  {output 1355 mshr_freed {5 9 13 17 33 53}}
  {output 1360 mshr_freed {1}}
  {output 1145 mshr_ingress_wdb_free {2 4}}
  {output 1150 mshr_ingress_wdb_free {1}}
  {output 1155 mshr_ingress_wdb_free {0 3}}
  {output 1170 mshr_ingress_wdb_free {5}}
  {output 965 mshr_rsp_fill_push {0-532}}
  {output 1025 mshr_rsp_fill_push {533}}
  {output 1065 mshr_rsp_fill_push_valid {}}
  {input 1015 rsp_mshr_fill_freed {}}
  {input 460 table_fill_head_f1 {15-16}}
  {input 465 table_fill_head_f1 {14}}
  {input 470 table_fill_head_f1 {13}}
  {input 495 table_fill_head_f1 {19}}
  {input 500 table_fill_head_f1 {18}}
  {input 510 table_fill_head_f1 {20}}
  {input 515 table_fill_head_f1 {17}}
  {input 1000 table_fill_head_f1 {0-12}}
  {input 475 target_fill_data_f2 {17}}
  {input 1015 target_fill_data_f2 {5-16}}
  {input 1035 target_fill_data_f2 {0-4}}
}
dict set part_port_budgets sfl_mshr_read_queue {
  {input 1165 axi_mshr_read_req_ready {}}
  {output 805 mshr_axi_read_req {19 35}}
  {output 810 mshr_axi_read_req {3}}
  {output 815 mshr_axi_read_req {0-2 4-18 20-34 36-41 46}}
  {output 820 mshr_axi_read_req {42-45 47}}
  {output 1125 mshr_axi_read_req_valid {}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 960 pipe_mshr_cmd_p3 {38 46}}
  {input 965 pipe_mshr_cmd_p3 {32-37 39 41 43 45 47 49-50 55 57-58 60-68 70 72}}
  {input 970 pipe_mshr_cmd_p3 {40 42 44 48 51-54 56 59 69 71}}
  {input 975 pipe_mshr_cmd_p3 {31}}
  {input 985 pipe_mshr_cmd_p3 {30}}
  {input 1020 pipe_mshr_cmd_p3 {23-29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1195 pipe_mshr_cmd_p3 {73}}
  {input 1220 pipe_mshr_cmd_p3 {80}}
  {input 1230 pipe_mshr_cmd_p3 {74 78}}
  {input 1255 pipe_mshr_cmd_p3 {79}}
  {input 1260 pipe_mshr_cmd_p3 {77}}
  {input 1265 pipe_mshr_cmd_p3 {75}}
  {input 1270 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {18}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
}
dict set part_port_budgets sfl_mshr_table {
  {input 560 axi_table_accept {0-6}}
  {input 560 axi_table_head {0-6}}
  {input 915 fill_table_release_f5 {3}}
  {input 920 fill_table_release_f5 {6}}
  {input 925 fill_table_release_f5 {0-2}}
  {input 935 fill_table_release_f5 {4-5}}
  {input 905 fill_table_write_f3 {1 5}}
  {input 910 fill_table_write_f3 {4}}
  {input 915 fill_table_write_f3 {2}}
  {input 920 fill_table_write_f3 {3}}
  {input 925 fill_table_write_f3 {0}}
  {input 1405 fill_table_write_f3 {6}}
  {output 1020 mshr_any_free {}}
  {output 1570 mshr_pipe_free_count {0}}
  {output 1585 mshr_pipe_free_count {4-5}}
  {output 1600 mshr_pipe_free_count {1-3}}
  {output 1615 mshr_pipe_free_count {6}}
  {output 1120 mshr_pipe_free_index {1}}
  {output 1125 mshr_pipe_free_index {2}}
  {output 1185 mshr_pipe_free_index {3}}
  {output 1205 mshr_pipe_free_index {0}}
  {output 1210 mshr_pipe_free_index {5}}
  {output 1220 mshr_pipe_free_index {4}}
  {output 1475 mshr_pipe_join_ok_p3 {}}
  {output 405 mshr_pipe_lookup_p1 {22}}
  {output 435 mshr_pipe_lookup_p1 {20}}
  {output 440 mshr_pipe_lookup_p1 {2 4 11}}
  {output 445 mshr_pipe_lookup_p1 {1 6-8 10 12}}
  {output 450 mshr_pipe_lookup_p1 {0 3 5 9 13-15}}
  {output 470 mshr_pipe_lookup_p1 {21}}
  {output 515 mshr_pipe_lookup_p1 {19}}
  {output 585 mshr_pipe_lookup_p1 {18}}
  {output 605 mshr_pipe_lookup_p1 {17}}
  {output 625 mshr_pipe_lookup_p1 {16}}
  {input 760 pipe_mshr_check_p2 {43}}
  {input 765 pipe_mshr_check_p2 {45-47}}
  {input 795 pipe_mshr_check_p2 {44}}
  {input 830 pipe_mshr_check_p2 {39 48}}
  {input 845 pipe_mshr_check_p2 {28 42}}
  {input 855 pipe_mshr_check_p2 {37}}
  {input 865 pipe_mshr_check_p2 {3 31}}
  {input 870 pipe_mshr_check_p2 {19 22}}
  {input 875 pipe_mshr_check_p2 {13}}
  {input 880 pipe_mshr_check_p2 {8 23-24 26}}
  {input 885 pipe_mshr_check_p2 {6-7 11-12 17 40}}
  {input 890 pipe_mshr_check_p2 {30}}
  {input 895 pipe_mshr_check_p2 {20 33}}
  {input 900 pipe_mshr_check_p2 {0-2}}
  {input 905 pipe_mshr_check_p2 {4 14}}
  {input 910 pipe_mshr_check_p2 {16 21}}
  {input 915 pipe_mshr_check_p2 {15 18 29 41}}
  {input 920 pipe_mshr_check_p2 {36}}
  {input 925 pipe_mshr_check_p2 {27}}
  {input 930 pipe_mshr_check_p2 {5 10}}
  {input 935 pipe_mshr_check_p2 {9 25 34}}
  {input 945 pipe_mshr_check_p2 {32 38}}
  {input 950 pipe_mshr_check_p2 {35}}
  {input 980 pipe_mshr_check_p2 {50}}
  {input 1235 pipe_mshr_check_p2 {49}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 960 pipe_mshr_cmd_p3 {38 46}}
  {input 965 pipe_mshr_cmd_p3 {32-37 39 41 43 45 47 49-50 55 57-58 60-68 70 72}}
  {input 970 pipe_mshr_cmd_p3 {40 42 44 48 51-54 56 59 69 71}}
  {input 975 pipe_mshr_cmd_p3 {31}}
  {input 985 pipe_mshr_cmd_p3 {30}}
  {input 1020 pipe_mshr_cmd_p3 {23-29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1195 pipe_mshr_cmd_p3 {73}}
  {input 1220 pipe_mshr_cmd_p3 {80}}
  {input 1230 pipe_mshr_cmd_p3 {74 78}}
  {input 1255 pipe_mshr_cmd_p3 {79}}
  {input 1260 pipe_mshr_cmd_p3 {77}}
  {input 1265 pipe_mshr_cmd_p3 {75}}
  {input 1270 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {18}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 405 pipe_mshr_lookup_p1 {6}}
  {input 410 pipe_mshr_lookup_p1 {0-5 7}}
  {input 420 pipe_mshr_lookup_p1 {52-53}}
  {input 435 pipe_mshr_lookup_p1 {50-51}}
  {input 440 pipe_mshr_lookup_p1 {54}}
  {input 470 pipe_mshr_lookup_p1 {9}}
  {input 480 pipe_mshr_lookup_p1 {8}}
  {input 495 pipe_mshr_lookup_p1 {24}}
  {input 500 pipe_mshr_lookup_p1 {26}}
  {input 505 pipe_mshr_lookup_p1 {47}}
  {input 510 pipe_mshr_lookup_p1 {11 13-14 22 28 30-31 42 44-46 48-49}}
  {input 515 pipe_mshr_lookup_p1 {10 12 17-21 23 29}}
  {input 520 pipe_mshr_lookup_p1 {16 25 27 32 35 37-38 40-41 43}}
  {input 525 pipe_mshr_lookup_p1 {15 34 39}}
  {input 530 pipe_mshr_lookup_p1 {33 36}}
  {input 675 pipe_mshr_lookup_p1 {55}}
  {output 980 table_fill_head_f1 {0-12}}
  {output 1465 table_fill_head_f1 {17}}
  {output 1470 table_fill_head_f1 {20}}
  {output 1480 table_fill_head_f1 {18}}
  {output 1485 table_fill_head_f1 {19}}
  {output 1515 table_fill_head_f1 {13-14}}
  {output 1520 table_fill_head_f1 {15}}
  {output 1525 table_fill_head_f1 {16}}
  {output 1000 table_target_slots {105 111 117 153 159}}
  {output 1005 table_target_slots {27 33 39 63 96 99 114 162 177 183 186 189}}
  {output 1010 table_target_slots {24 30 36 42 45 51 57 66 69 72 75 78 81 84 87 90 93 102 107-108 113 116 120 123 126 129 132 135 138 144 147 155 165 168 171 174 179 185}}
  {output 1015 table_target_slots {0 2-3 6 9 12 15 18 21 48 54 60 83 92 95 98 101 119 121 124 130 133 136 141-142 146 148-150 154 156-157 160-161 164 166-167 170 180 188 191}}
  {output 1020 table_target_slots {5 8 11 14 17 20 23 50 53 56 59 62 65 68 71 74 77 80 89 104 110 122 125 127-128 131 134 137 139-140 143 145 151-152 158 163 173 176 182}}
  {output 1025 table_target_slots {26 29 32 35 38 41 44 47 86}}
  {output 1035 table_target_slots {10 37 43}}
  {output 1040 table_target_slots {1 4 7 13 16 19 22 25 28 31 34 40 46 49 52 55 58 61 64 67 70 73 76 79 82 85 88 91 94 103 106 190}}
  {output 1045 table_target_slots {97 100 109 112 115 118 169 172 175 178 181 184 187}}
}
dict set part_port_budgets sfl_mshr_targets {
  {input 1585 fill_target_load_f1 {}}
  {input 1410 fill_target_read_addr_f0 {0-2}}
  {input 1510 fill_target_read_addr_f0 {4 7}}
  {input 1520 fill_target_read_addr_f0 {3}}
  {input 1530 fill_target_read_addr_f0 {6 8}}
  {input 1545 fill_target_read_addr_f0 {5}}
  {input 1615 fill_target_read_en_f0 {}}
  {input 1675 fill_target_wdb_room_f1 {}}
  {output 995 mshr_ingress_wdb_read {0-4}}
  {output 1555 mshr_ingress_wdb_read {5}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 960 pipe_mshr_cmd_p3 {38 46}}
  {input 965 pipe_mshr_cmd_p3 {32-37 39 41 43 45 47 49-50 55 57-58 60-68 70 72}}
  {input 970 pipe_mshr_cmd_p3 {40 42 44 48 51-54 56 59 69 71}}
  {input 975 pipe_mshr_cmd_p3 {31}}
  {input 985 pipe_mshr_cmd_p3 {30}}
  {input 1020 pipe_mshr_cmd_p3 {23-29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1195 pipe_mshr_cmd_p3 {73}}
  {input 1220 pipe_mshr_cmd_p3 {80}}
  {input 1230 pipe_mshr_cmd_p3 {74 78}}
  {input 1255 pipe_mshr_cmd_p3 {79}}
  {input 1260 pipe_mshr_cmd_p3 {77}}
  {input 1265 pipe_mshr_cmd_p3 {75}}
  {input 1270 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {18}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 935 table_target_slots {97 169 172 175 178 184}}
  {input 940 table_target_slots {1 4 46 49 52 55 58 61 64 67 70 73 76 79 82 85 88 94 100 103 106 109 112 115 118 181 187 190}}
  {input 945 table_target_slots {7 10 13 16 19 22 25 28 31 34 37 40 43 91}}
  {input 955 table_target_slots {26 29 32 35 38 41 44 47 86}}
  {input 960 table_target_slots {11 23 53 56 65 71 74 77 80 110 122 125 131 134 137 139-140 151-152 158 163 173 176 182}}
  {input 965 table_target_slots {0 2 5-6 8-9 12 14-15 17-18 20-21 50 54 59-60 62 68 83 89 92 95 98 101 104 121 124 127-128 130 133 136 142-143 145-146 148-149 154 156-157 161 166 170 191}}
  {input 970 table_target_slots {3 24 30 36 42 45 48 51 57 66 72 78 81 84 90 93 102 107-108 113 116 119-120 123 126 132 135 138 141 147 150 155 160 164 167-168 174 179-180 185 188}}
  {input 975 table_target_slots {27 33 39 63 69 75 87 96 99 114 129 144 162 165 171 177 183 186 189}}
  {input 980 table_target_slots {105 111 117 153 159}}
  {output 945 target_fill_data_f2 {0-4}}
  {output 965 target_fill_data_f2 {5-16}}
  {output 1505 target_fill_data_f2 {17}}
}
# END GENERATED PART BUDGETS sfl_mshr
# BEGIN GENERATED PART BUDGETS sfl_ingress
# Written by syn/port_budget.py --parent sfl_ingress from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_ingress_issue {
  {output 800 ingress_pipe_op_p0 {64}}
  {output 825 ingress_pipe_op_p0 {61-63 65 85 93}}
  {output 830 ingress_pipe_op_p0 {59 72 82 86 89 91}}
  {output 835 ingress_pipe_op_p0 {60 66-68 73-74 76-77 83-84 87-88 90 92}}
  {output 840 ingress_pipe_op_p0 {75}}
  {output 850 ingress_pipe_op_p0 {69-71}}
  {output 880 ingress_pipe_op_p0 {54}}
  {output 895 ingress_pipe_op_p0 {55 142}}
  {output 905 ingress_pipe_op_p0 {0-3}}
  {output 915 ingress_pipe_op_p0 {47-48 52-53}}
  {output 925 ingress_pipe_op_p0 {139-141 143}}
  {output 930 ingress_pipe_op_p0 {28-46 49-51}}
  {output 1085 ingress_pipe_op_p0 {136}}
  {output 1095 ingress_pipe_op_p0 {110 118-119 127}}
  {output 1100 ingress_pipe_op_p0 {81 115 126 128-132}}
  {output 1105 ingress_pipe_op_p0 {117 134 137}}
  {output 1110 ingress_pipe_op_p0 {78-80 111-114 116 120-125 133 135}}
  {output 1125 ingress_pipe_op_p0 {138}}
  {output 1155 ingress_pipe_op_p0 {96 98 100 105 107}}
  {output 1160 ingress_pipe_op_p0 {95 97 101 103 106 109}}
  {output 1165 ingress_pipe_op_p0 {99}}
  {output 1170 ingress_pipe_op_p0 {94 102 104 108}}
  {output 1205 ingress_pipe_op_p0 {11}}
  {output 1215 ingress_pipe_op_p0 {4-10}}
  {output 1240 ingress_pipe_op_p0 {19}}
  {output 1245 ingress_pipe_op_p0 {27}}
  {output 1250 ingress_pipe_op_p0 {12-18}}
  {output 1255 ingress_pipe_op_p0 {20-26 57-58}}
  {output 1260 ingress_pipe_op_p0 {56}}
  {output 1355 ingress_pipe_op_p0 {145}}
  {output 1380 ingress_pipe_op_p0 {144}}
  {input 560 lock_issue_maint_taken {}}
  {input 630 maint_ingress_op {58}}
  {input 675 maint_ingress_op {20-21 24-25}}
  {input 680 maint_ingress_op {22-23}}
  {input 685 maint_ingress_op {18 26 56}}
  {input 690 maint_ingress_op {12-13 16-17 19 27 57}}
  {input 695 maint_ingress_op {14-15}}
  {input 705 maint_ingress_op {4-5 8-9}}
  {input 710 maint_ingress_op {6-7}}
  {input 715 maint_ingress_op {10}}
  {input 725 maint_ingress_op {11}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 975 pipe_ingress_hold {}}
  {input 1015 pipe_stall {}}
  {input 580 store_issue_req_p0 {35 40 45}}
  {input 585 store_issue_req_p0 {36 43-44 47}}
  {input 590 store_issue_req_p0 {37 39 46 48-49}}
  {input 595 store_issue_req_p0 {38 41-42 50}}
  {input 605 store_issue_req_p0 {79}}
  {input 610 store_issue_req_p0 {19-20 53 57 61 63 66 74 76}}
  {input 615 store_issue_req_p0 {21 52 54-55 58 62 64-65 71-72 75}}
  {input 620 store_issue_req_p0 {22 51 59-60 67-69 78}}
  {input 625 store_issue_req_p0 {56 70 73 77}}
  {input 740 store_issue_req_p0 {10 12}}
  {input 745 store_issue_req_p0 {11 16 31 33}}
  {input 750 store_issue_req_p0 {1 4 7-9 13-15 17-18 23-25 27 29-30 32 34}}
  {input 755 store_issue_req_p0 {0 2-3 6 26 28}}
  {input 765 store_issue_req_p0 {5}}
  {input 1335 table_issue_pick {8 11}}
  {input 1340 table_issue_pick {9-10 13 15 23-24 26 28}}
  {input 1345 table_issue_pick {7 14 27 29 31}}
  {input 1350 table_issue_pick {5 12 17 20-21 25}}
  {input 1360 table_issue_pick {30}}
  {input 1365 table_issue_pick {1 3 19 22}}
  {input 1375 table_issue_pick {2}}
  {input 1380 table_issue_pick {0 16}}
  {input 1385 table_issue_pick {4 18}}
  {input 1390 table_issue_pick {6}}
}
dict set part_port_budgets sfl_ingress_mesh {
  {output 920 ingress_err_event {88}}
  {output 940 ingress_err_event {86}}
  {output 955 ingress_err_event {43-84}}
  {output 960 ingress_err_event {16-27 39 85}}
  {output 965 ingress_err_event {32-38 87}}
  {output 990 ingress_err_event {89}}
  {output 1020 ingress_err_event {0-15 28-31 40-42}}
  {output 905 ingress_req_err_event {88}}
  {output 925 ingress_req_err_event {86}}
  {output 960 ingress_req_err_event {8-10 16-27 43-84}}
  {output 1005 ingress_req_err_event {89}}
  {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
  {input 840 maint_ingress_init_done {}}
  {output 865 mesh_lock_accept_set {3}}
  {output 870 mesh_lock_accept_set {1-2 4 7}}
  {output 885 mesh_lock_accept_set {0 5-6}}
  {input 560 mesh_req_addr {0-41}}
  {input 560 mesh_req_opcode {0-2}}
  {input 560 mesh_req_partition {0-3}}
  {input 560 mesh_req_prefetch {}}
  {input 560 mesh_req_signature {0-11}}
  {input 560 mesh_req_txn_id {0-11}}
  {input 560 mesh_req_valid {}}
  {output 1075 mesh_table_accept {}}
  {output 805 mesh_table_accept_data {}}
  {output 850 mesh_table_pair {}}
  {output 905 mesh_table_pair_entry {1 4}}
  {output 910 mesh_table_pair_entry {0 2-3}}
  {output 515 mesh_table_req {0-4}}
  {output 735 mesh_table_req {18}}
  {output 755 mesh_table_req {77-79}}
  {output 760 mesh_table_req {23-34}}
  {output 765 mesh_table_req {6-17 19-22}}
  {output 930 mesh_table_req {5}}
  {output 1180 mesh_table_req {55 58 64 69}}
  {output 1185 mesh_table_req {60 68 75}}
  {output 1190 mesh_table_req {49 56 61}}
  {output 1195 mesh_table_req {45 65 67 76}}
  {output 1200 mesh_table_req {46 51-54 57 59 62-63 66 71-74}}
  {output 1205 mesh_table_req {35-37 42 44 47 50 70}}
  {output 1210 mesh_table_req {39 43}}
  {output 1215 mesh_table_req {48}}
  {output 1220 mesh_table_req {38 40-41}}
  {input 560 mesh_wdata_byte_en {0-63}}
  {input 560 mesh_wdata_data {0-511}}
  {input 560 mesh_wdata_poison {0-7}}
  {input 560 mesh_wdata_txn_id {0-11}}
  {input 560 mesh_wdata_valid {}}
  {output 695 mesh_wdb_store {}}
  {output 590 mesh_wdb_store_data {11-70}}
  {output 625 mesh_wdb_store_data {8-10 71}}
  {output 725 mesh_wdb_store_data {0-7 72-583}}
  {output 560 slice_req_credit {}}
  {output 560 slice_wdata_credit {}}
  {input 1165 table_credit_free {}}
  {input 940 table_ingress_accept_index {3}}
  {input 960 table_ingress_accept_index {2 4}}
  {input 1060 table_ingress_accept_index {0}}
  {input 1080 table_ingress_accept_index {1}}
  {input 635 table_ingress_space {}}
  {input 1305 wdb_credit_free_count {1}}
  {input 1465 wdb_credit_free_count {0}}
  {input 695 wdb_ingress_space {}}
  {input 830 wdb_ingress_store_index {1-2}}
  {input 835 wdb_ingress_store_index {4}}
  {input 840 wdb_ingress_store_index {3}}
  {input 875 wdb_ingress_store_index {0}}
}
dict set part_port_budgets sfl_maint_lock {
  {input 1095 ingress_lock_accept_set {5-6}}
  {input 1100 ingress_lock_accept_set {0}}
  {input 1110 ingress_lock_accept_set {1-2 4 7}}
  {input 1115 ingress_lock_accept_set {3}}
  {output 360 ingress_maint_op_taken {}}
  {input 905 ingress_table_accept {}}
  {output 1410 lock_table_block {30}}
  {output 1415 lock_table_block {5-6 15 17 19-20 22-23 25 29}}
  {output 1420 lock_table_block {3-4 7-10 12-14 16 21 28 31}}
  {output 1425 lock_table_block {0-2 11 24 26-27}}
  {output 1430 lock_table_block {18}}
  {output 1425 lock_table_maint_match {10}}
  {output 1430 lock_table_maint_match {5 9 31}}
  {output 1435 lock_table_maint_match {21 30}}
  {output 1445 lock_table_maint_match {2 8 11 14 17 22}}
  {output 1450 lock_table_maint_match {1 4 13 19 24 28-29}}
  {output 1455 lock_table_maint_match {7 15 23 27}}
  {output 1460 lock_table_maint_match {0 3 6 12 16 18 25-26}}
  {output 1465 lock_table_maint_match {20}}
  {output 1405 lock_table_maint_wins {}}
  {input 630 maint_ingress_op {58}}
  {input 675 maint_ingress_op {20-21 24-25}}
  {input 680 maint_ingress_op {22-23}}
  {input 685 maint_ingress_op {18 26 56}}
  {input 690 maint_ingress_op {12-13 16-17 19 27 57}}
  {input 695 maint_ingress_op {14-15}}
  {input 705 maint_ingress_op {4-5 8-9}}
  {input 710 maint_ingress_op {6-7}}
  {input 715 maint_ingress_op {10}}
  {input 725 maint_ingress_op {11}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 750 maint_ingress_op_valid {}}
  {input 975 pipe_ingress_hold {}}
  {input 1015 pipe_stall {}}
  {input 940 table_ingress_accept_index {3}}
  {input 960 table_ingress_accept_index {2 4}}
  {input 1060 table_ingress_accept_index {0}}
  {input 1080 table_ingress_accept_index {1}}
  {input 970 table_issue_valid {27 31}}
  {input 975 table_issue_valid {5 8}}
  {input 980 table_issue_valid {14 30}}
  {input 990 table_issue_valid {22}}
  {input 995 table_issue_valid {3 10 17-20 23-25}}
  {input 1000 table_issue_valid {0-1 4 6-7 9 13 15-16 21 26 29}}
  {input 1005 table_issue_valid {2 11-12 28}}
  {input 1030 table_lock_in_flight {14}}
  {input 1045 table_lock_in_flight {9}}
  {input 1065 table_lock_in_flight {13 16 24 28}}
  {input 1070 table_lock_in_flight {1 8 11 27}}
  {input 1075 table_lock_in_flight {26}}
  {input 1080 table_lock_in_flight {17 25}}
  {input 1090 table_lock_in_flight {22}}
  {input 1095 table_lock_in_flight {12 31}}
  {input 1100 table_lock_in_flight {0 15}}
  {input 1105 table_lock_in_flight {4-5 10 29}}
  {input 1110 table_lock_in_flight {6 21 23}}
  {input 1115 table_lock_in_flight {3}}
  {input 1120 table_lock_in_flight {7}}
  {input 1135 table_lock_in_flight {30}}
  {input 1140 table_lock_in_flight {19-20}}
  {input 1150 table_lock_in_flight {18}}
  {input 1160 table_lock_in_flight {2}}
  {input 660 table_lock_picked {3 10 12}}
  {input 665 table_lock_picked {23}}
  {input 670 table_lock_picked {15 17}}
  {input 675 table_lock_picked {16 20 25}}
  {input 680 table_lock_picked {22}}
  {input 695 table_lock_picked {13 18 27}}
  {input 700 table_lock_picked {0 2 5 26}}
  {input 705 table_lock_picked {4 11 14 21 31}}
  {input 715 table_lock_picked {1 9 29}}
  {input 720 table_lock_picked {7 24 30}}
  {input 725 table_lock_picked {28}}
  {input 735 table_lock_picked {8 19}}
  {input 740 table_lock_picked {6}}
  {input 815 table_lock_ready {26}}
  {input 825 table_lock_ready {28}}
  {input 835 table_lock_ready {3}}
  {input 845 table_lock_ready {1 12 20}}
  {input 850 table_lock_ready {24}}
  {input 855 table_lock_ready {2 5 9 11}}
  {input 860 table_lock_ready {22}}
  {input 865 table_lock_ready {14 23}}
  {input 870 table_lock_ready {30}}
  {input 875 table_lock_ready {15}}
  {input 885 table_lock_ready {7-8 27 29}}
  {input 890 table_lock_ready {4 17-19 25}}
  {input 895 table_lock_ready {31}}
  {input 905 table_lock_ready {0 6 16}}
  {input 910 table_lock_ready {21}}
  {input 915 table_lock_ready {10 13}}
  {input 810 table_lock_set {119}}
  {input 815 table_lock_set {114-115 245 247}}
  {input 820 table_lock_set {116 118 241-242 255}}
  {input 825 table_lock_set {216-217 221}}
  {input 830 table_lock_set {41 45-46 218}}
  {input 835 table_lock_set {47 185 187 244 250-253}}
  {input 840 table_lock_set {65 71 126 225 229-230 248}}
  {input 845 table_lock_set {64 67-69 121 124 127 161 163 165-166 211 215 219-220 222-223 228}}
  {input 850 table_lock_set {28 37-38 109 112 117 191 209-210 240 243}}
  {input 855 table_lock_set {3 17 20 22-23 26 32 35 78 89 107 167 184 189 198 201 204-205 246}}
  {input 860 table_lock_set {31 56 59 61 72 74 76 104 108 110-111 123 162 193 197 208 224}}
  {input 865 table_lock_set {25 27 60 62 75 77 79 92-93 106 120 190 200 203 207 212-214 226}}
  {input 870 table_lock_set {7 30 49 55 57 70 73 94 97-98 101-102 105 122 125 129 144-146 148 176-183 196}}
  {input 875 table_lock_set {1 6 19 50 52 54 66 113 132 134 141 169 171 175 192 199}}
  {input 880 table_lock_set {8 10 12 24 29 39-40 42-43 48 90 95 135 138 188 249 254}}
  {input 885 table_lock_set {5 9 11 14-15 34 36 140}}
  {input 890 table_lock_set {13 18 33 44 51 99 128 130 133 137 139 142 147 151 164 227}}
  {input 895 table_lock_set {0 2 87 143 160 168 202 206}}
  {input 900 table_lock_set {21 80 82-85 136 150 154 156-159 186 231}}
  {input 905 table_lock_set {16 81 88 91 96 149 152-153 155 195 232 234 236-239}}
  {input 910 table_lock_set {53 58 63 86 100 103 170 172-174 194 233 235}}
  {input 925 table_lock_set {4 131}}
}
dict set part_port_budgets sfl_req_store {
  {input 905 ingress_store_accept {}}
  {input 1130 ingress_store_pair {}}
  {input 1070 ingress_store_pair_entry {0 2-3}}
  {input 1075 ingress_store_pair_entry {1 4}}
  {input 830 ingress_store_pair_wdb {1-2}}
  {input 835 ingress_store_pair_wdb {4}}
  {input 840 ingress_store_pair_wdb {3}}
  {input 875 ingress_store_pair_wdb {0}}
  {input 765 ingress_store_req {38 40-41 48}}
  {input 770 ingress_store_req {39 43}}
  {input 775 ingress_store_req {35-37 42 44 47 70}}
  {input 780 ingress_store_req {46 50-51 53-54 57 59 62 66 71-74}}
  {input 785 ingress_store_req {45 52 63 65 67 76}}
  {input 790 ingress_store_req {49 61}}
  {input 795 ingress_store_req {56 60 68 75}}
  {input 800 ingress_store_req {55 58 64 69}}
  {input 1055 ingress_store_req {5}}
  {input 1220 ingress_store_req {6-17 19-34}}
  {input 1225 ingress_store_req {77-79}}
  {input 1245 ingress_store_req {18}}
  {input 1465 ingress_store_req {0-4}}
  {input 975 pipe_ingress_hold {}}
  {input 1015 pipe_stall {}}
  {output 1215 store_issue_req_p0 {5}}
  {output 1225 store_issue_req_p0 {2-3 6 28}}
  {output 1230 store_issue_req_p0 {0-1 4 7-9 13-15 17-18 23-27 30 32 34}}
  {output 1235 store_issue_req_p0 {16 29 31 33}}
  {output 1240 store_issue_req_p0 {10-12}}
  {output 1355 store_issue_req_p0 {77}}
  {output 1360 store_issue_req_p0 {51 56 59-60 67-68 70 73 78}}
  {output 1365 store_issue_req_p0 {22 55 69 71-72 75}}
  {output 1370 store_issue_req_p0 {19-21 52-54 57-58 61-66 74 76}}
  {output 1375 store_issue_req_p0 {79}}
  {output 1385 store_issue_req_p0 {41}}
  {output 1390 store_issue_req_p0 {37-39 42 46 48 50}}
  {output 1395 store_issue_req_p0 {36 44 47 49}}
  {output 1400 store_issue_req_p0 {35 40 43 45}}
  {output 1135 store_table_line_hit {21 31}}
  {output 1140 store_table_line_hit {26}}
  {output 1145 store_table_line_hit {0 6 16}}
  {output 1150 store_table_line_hit {1-2 4 8 10-11 13 15 19 22 27}}
  {output 1155 store_table_line_hit {5 7 14 17 24-25 28}}
  {output 1160 store_table_line_hit {3 18}}
  {output 1165 store_table_line_hit {9 12 20 23}}
  {output 1175 store_table_line_hit {30}}
  {output 1180 store_table_line_hit {29}}
  {input 940 table_store_accept_index {3}}
  {input 960 table_store_accept_index {2 4}}
  {input 1060 table_store_accept_index {0}}
  {input 1080 table_store_accept_index {1}}
  {input 1335 table_store_pick {8 11}}
  {input 1340 table_store_pick {9-10 13 15 23-24 26 28}}
  {input 1345 table_store_pick {7 14 27 29 31}}
  {input 1350 table_store_pick {5 12 17 20-21 25}}
  {input 1360 table_store_pick {30}}
  {input 1365 table_store_pick {1 3 19 22}}
  {input 1375 table_store_pick {2}}
  {input 1380 table_store_pick {0 16}}
  {input 1385 table_store_pick {4 18}}
  {input 1390 table_store_pick {6}}
}
dict set part_port_budgets sfl_req_table {
  {input 905 ingress_table_accept {}}
  {input 1175 ingress_table_accept_data {}}
  {input 1130 ingress_table_pair {}}
  {input 1070 ingress_table_pair_entry {0 2-3}}
  {input 1075 ingress_table_pair_entry {1 4}}
  {input 765 ingress_table_req {38 40-41 48}}
  {input 770 ingress_table_req {39 43}}
  {input 775 ingress_table_req {35-37 42 44 47 70}}
  {input 780 ingress_table_req {46 50-51 53-54 57 59 62 66 71-74}}
  {input 785 ingress_table_req {45 52 63 65 67 76}}
  {input 790 ingress_table_req {49 61}}
  {input 795 ingress_table_req {56 60 68 75}}
  {input 800 ingress_table_req {55 58 64 69}}
  {input 1055 ingress_table_req {5}}
  {input 1220 ingress_table_req {6-17 19-34}}
  {input 1225 ingress_table_req {77-79}}
  {input 1245 ingress_table_req {18}}
  {input 1465 ingress_table_req {0-4}}
  {input 555 lock_table_block {0-2 11 18 24 26-27}}
  {input 560 lock_table_block {3-4 7-10 13-14 21 28 31}}
  {input 565 lock_table_block {5-6 12 15-17 19-20 22-23 25 29}}
  {input 575 lock_table_block {30}}
  {input 515 lock_table_maint_match {20}}
  {input 520 lock_table_maint_match {0 3 6 12 16 18 25-26}}
  {input 525 lock_table_maint_match {7 15 23 27}}
  {input 530 lock_table_maint_match {24 29}}
  {input 535 lock_table_maint_match {1-2 4 8 11 13-14 17 19 22 28}}
  {input 545 lock_table_maint_match {21 30}}
  {input 550 lock_table_maint_match {5 9 31}}
  {input 555 lock_table_maint_match {10}}
  {input 580 lock_table_maint_wins {}}
  {input 840 maint_ingress_init_done {}}
  {input 975 pipe_ingress_hold {}}
  {input 1040 pipe_ingress_outcome_p3 {11-15}}
  {input 1120 pipe_ingress_outcome_p3 {0}}
  {input 1160 pipe_ingress_outcome_p3 {1}}
  {input 1170 pipe_ingress_outcome_p3 {2}}
  {input 1265 pipe_ingress_outcome_p3 {3}}
  {input 1290 pipe_ingress_outcome_p3 {5}}
  {input 1330 pipe_ingress_outcome_p3 {4}}
  {input 1375 pipe_ingress_outcome_p3 {16}}
  {input 1405 pipe_ingress_outcome_p3 {7-8}}
  {input 1425 pipe_ingress_outcome_p3 {6}}
  {input 1490 pipe_ingress_outcome_p3 {10}}
  {input 1520 pipe_ingress_outcome_p3 {9}}
  {input 1015 pipe_stall {}}
  {input 800 store_table_line_hit {29}}
  {input 805 store_table_line_hit {30}}
  {input 815 store_table_line_hit {9 12 20}}
  {input 820 store_table_line_hit {3 18 23}}
  {input 825 store_table_line_hit {5 7 14 17 24-25 28}}
  {input 830 store_table_line_hit {1-2 4 8 10-11 15 19 22 27}}
  {input 835 store_table_line_hit {0 6 13 16}}
  {input 840 store_table_line_hit {26}}
  {input 845 store_table_line_hit {21 31}}
  {output 820 table_credit_free {}}
  {output 900 table_ingress_accept_index {1}}
  {output 920 table_ingress_accept_index {0}}
  {output 1020 table_ingress_accept_index {2 4}}
  {output 1045 table_ingress_accept_index {3}}
  {output 1345 table_ingress_space {}}
  {output 590 table_issue_pick {6}}
  {output 595 table_issue_pick {4 18}}
  {output 600 table_issue_pick {0 16}}
  {output 605 table_issue_pick {2}}
  {output 615 table_issue_pick {1 3 19 22}}
  {output 620 table_issue_pick {30}}
  {output 630 table_issue_pick {17 25}}
  {output 635 table_issue_pick {5 7 12 14 20-21 27 29 31}}
  {output 640 table_issue_pick {9 13 15 23-24 26 28}}
  {output 645 table_issue_pick {8 10-11}}
  {output 980 table_issue_valid {0-2 4 6-7 9 11-12 15 21 26 28-29}}
  {output 985 table_issue_valid {3 13 16-20 23-25}}
  {output 990 table_issue_valid {10 22}}
  {output 1000 table_issue_valid {14}}
  {output 1005 table_issue_valid {5 8 30}}
  {output 1010 table_issue_valid {27 31}}
  {output 825 table_lock_in_flight {2}}
  {output 830 table_lock_in_flight {18}}
  {output 840 table_lock_in_flight {20}}
  {output 845 table_lock_in_flight {19}}
  {output 850 table_lock_in_flight {30}}
  {output 860 table_lock_in_flight {7}}
  {output 865 table_lock_in_flight {3}}
  {output 870 table_lock_in_flight {6 23}}
  {output 875 table_lock_in_flight {5 10 21 29}}
  {output 880 table_lock_in_flight {0 4 15}}
  {output 885 table_lock_in_flight {31}}
  {output 890 table_lock_in_flight {12 22}}
  {output 900 table_lock_in_flight {25}}
  {output 905 table_lock_in_flight {17 26}}
  {output 910 table_lock_in_flight {1 8 27}}
  {output 915 table_lock_in_flight {11 13 16 24 28}}
  {output 940 table_lock_in_flight {9}}
  {output 950 table_lock_in_flight {14}}
  {output 1240 table_lock_picked {6}}
  {output 1245 table_lock_picked {19}}
  {output 1250 table_lock_picked {8}}
  {output 1260 table_lock_picked {7 24 28}}
  {output 1265 table_lock_picked {9 29-30}}
  {output 1270 table_lock_picked {1}}
  {output 1275 table_lock_picked {4 11 21 31}}
  {output 1280 table_lock_picked {2 5 14 26}}
  {output 1285 table_lock_picked {0 13 27}}
  {output 1290 table_lock_picked {18}}
  {output 1300 table_lock_picked {22}}
  {output 1305 table_lock_picked {16 25}}
  {output 1310 table_lock_picked {15 17 20}}
  {output 1320 table_lock_picked {3 10 12 23}}
  {output 1065 table_lock_ready {10}}
  {output 1070 table_lock_ready {13 21}}
  {output 1075 table_lock_ready {0 16}}
  {output 1080 table_lock_ready {6}}
  {output 1085 table_lock_ready {31}}
  {output 1095 table_lock_ready {4 7-8 17-19 25 27 29}}
  {output 1105 table_lock_ready {15}}
  {output 1110 table_lock_ready {30}}
  {output 1115 table_lock_ready {14}}
  {output 1120 table_lock_ready {23}}
  {output 1125 table_lock_ready {5 9 11 22}}
  {output 1130 table_lock_ready {2 24}}
  {output 1135 table_lock_ready {12 20}}
  {output 1140 table_lock_ready {1}}
  {output 1150 table_lock_ready {3}}
  {output 1155 table_lock_ready {28}}
  {output 1165 table_lock_ready {26}}
  {output 1055 table_lock_set {4 131}}
  {output 1070 table_lock_set {53 58 63 86 100 103 170 172-174 194 233 235}}
  {output 1075 table_lock_set {16 88 91 96 149 153 155 195 232 234 236 238-239}}
  {output 1080 table_lock_set {80-83 85 150 152 156-157 186 231 237}}
  {output 1085 table_lock_set {0 2 21 84 87 136 154 158-160 168 202 206}}
  {output 1090 table_lock_set {13 18 33 51 99 130 137 139 142-143 147 151 227}}
  {output 1095 table_lock_set {5 9 11 15 34 36 44 128 133 140 164}}
  {output 1100 table_lock_set {8 10 12 14 24 29 39-40 42 48 90 95 249}}
  {output 1105 table_lock_set {1 6 19 43 50 52 54 66 113 132 134-135 138 141 188 192 199 254}}
  {output 1110 table_lock_set {30 49 57 70 73 94 97-98 101-102 129 144-146 148 169 171 175-183 196}}
  {output 1115 table_lock_set {7 25 27 55 60 62 75 77 79 92-93 105-106 120 122 125 190 200 203 207 212 214 226}}
  {output 1120 table_lock_set {31 56 59 61 74 76 104 108 111 123 193 197 208 213}}
  {output 1125 table_lock_set {3 22-23 35 72 78 89 107 110 162 167 184 189 198 201 204-205 224 246}}
  {output 1130 table_lock_set {17 20 26 28 32 37-38 109 112 117 191 210 240 243}}
  {output 1135 table_lock_set {64 68-69 127 161 163 165-166 209 211 215 220 222-223 228}}
  {output 1140 table_lock_set {65 67 71 121 124 126 219 225 230 248}}
  {output 1145 table_lock_set {47 187 229 244 250-253}}
  {output 1150 table_lock_set {41 45-46 185}}
  {output 1155 table_lock_set {216-218 221}}
  {output 1160 table_lock_set {118 255}}
  {output 1165 table_lock_set {114-116 241-242 245 247}}
  {output 1175 table_lock_set {119}}
  {output 1565 table_pipe_starve {75}}
  {output 1575 table_pipe_starve {37}}
  {output 1585 table_pipe_starve {11}}
  {output 1595 table_pipe_starve {5 70}}
  {output 1605 table_pipe_starve {42 60 63 73}}
  {output 1610 table_pipe_starve {38-41 44-46 49 51-56 58-59 64-66 68-69 71}}
  {output 1615 table_pipe_starve {36 43 47-48 50 57 61-62 67 72 74}}
  {output 1620 table_pipe_starve {14-15 24-25 29 32 35}}
  {output 1625 table_pipe_starve {3 8 12-13 16-23 26-28 30-31 33}}
  {output 1630 table_pipe_starve {1 4 6-7 9-10 34}}
  {output 1635 table_pipe_starve {0 2}}
  {input 510 wake {3-4 19-20 35-36 51-52}}
  {input 515 wake {12 28 44 60}}
  {input 520 wake {6-8 15-16 22-24 29 31-32 38-40 47-48 54-56 63-64}}
  {input 525 wake {5 13 21 37 45 53 61}}
  {input 530 wake {10 14 17-18 26 30 33-34 42 46 50 58 62 65-66}}
  {input 535 wake {9 11 25 27 41 43 49 57 59}}
  {input 620 wake {68}}
  {input 625 wake {72 76 80 84 120}}
  {input 630 wake {99-100 115-116}}
  {input 635 wake {70 83 86 88}}
  {input 640 wake {67 78 92 104 117 119 124}}
  {input 645 wake {69 71 77 79 85 87 101 103 111 118 125 127-128}}
  {input 650 wake {81 97 102 109 112-113 126}}
  {input 655 wake {73 75 89 93 95-96 105 110 121-123 129}}
  {input 660 wake {74 82 90 94 106 108 130}}
  {input 665 wake {91 107}}
  {input 685 wake {98 114}}
  {input 765 wake {0-1}}
  {input 960 wake {2}}
}
dict set part_port_budgets sfl_wdb {
  {input 835 data_ingress_wdb_free_p5 {1}}
  {input 840 data_ingress_wdb_free_p5 {2}}
  {input 845 data_ingress_wdb_free_p5 {3-4}}
  {input 860 data_ingress_wdb_free_p5 {0}}
  {input 895 data_ingress_wdb_free_p5 {5}}
  {input 430 data_ingress_wdb_read_p4 {5}}
  {input 975 data_ingress_wdb_read_p4 {0-4}}
  {output 1175 ingress_mshr_wdb_grant {}}
  {output 1625 ingress_pipe_stall_req {}}
  {output 1225 ingress_wdb_rdata {0-6 72-583}}
  {output 1235 ingress_wdb_rdata {7}}
  {output 1245 ingress_wdb_rdata {10 14 24 28 32 36 40 44 48 52 56 60}}
  {output 1250 ingress_wdb_rdata {8-9 11-13 15 20-23 25-27 29-31 33-35 37-39 41-43 45-47 49-51 53-55 57-59 61-63}}
  {output 1255 ingress_wdb_rdata {64 68}}
  {output 1260 ingress_wdb_rdata {65-67 69-71}}
  {output 1270 ingress_wdb_rdata {16-19}}
  {input 1285 ingress_wdb_store {}}
  {input 1255 ingress_wdb_store_data {0-7 72-583}}
  {input 1360 ingress_wdb_store_data {8-10 71}}
  {input 1390 ingress_wdb_store_data {11-70}}
  {input 815 mshr_ingress_wdb_free {5}}
  {input 825 mshr_ingress_wdb_free {0 3}}
  {input 830 mshr_ingress_wdb_free {1}}
  {input 835 mshr_ingress_wdb_free {2 4}}
  {input 425 mshr_ingress_wdb_read {5}}
  {input 985 mshr_ingress_wdb_read {0-4}}
  {output 560 wdb_busy {0-31}}
  {output 515 wdb_credit_free_count {0}}
  {output 675 wdb_credit_free_count {1}}
  {output 1290 wdb_ingress_space {}}
  {output 1105 wdb_ingress_store_index {0}}
  {output 1140 wdb_ingress_store_index {3}}
  {output 1145 wdb_ingress_store_index {4}}
  {output 1150 wdb_ingress_store_index {1-2}}
}
# END GENERATED PART BUDGETS sfl_ingress
# BEGIN GENERATED PART BUDGETS sfl_data_array
# Written by syn/port_budget.py --parent sfl_data_array from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_data_access {
  {output 915 access_group_read_p4 {2-3}}
  {output 930 access_group_read_p4 {4-11}}
  {output 980 access_group_read_p4 {1}}
  {output 985 access_group_read_p4 {0}}
  {output 1010 access_group_read_p4 {12}}
  {output 915 access_read_cmd_p4 {75-76}}
  {output 940 access_read_cmd_p4 {79-86}}
  {output 950 access_read_cmd_p4 {31}}
  {output 960 access_read_cmd_p4 {0-30 32-74}}
  {output 985 access_read_cmd_p4 {77-78}}
  {output 1025 access_read_cmd_p4 {87}}
  {output 645 access_way_addr_fill {7}}
  {output 650 access_way_addr_fill {0-6}}
  {output 1005 access_way_addr_held {0-7}}
  {output 1015 access_way_addr_p4 {0-7}}
  {output 1020 access_way_addr_p7 {0-7}}
  {output 445 access_way_select {4 9 14 24 29 34 44 49 54 64 69 74}}
  {output 450 access_way_select {23 28 33 38 43 48 53 58 63 68}}
  {output 455 access_way_select {19 39 59 79}}
  {output 485 access_way_select {73 78}}
  {output 500 access_way_select {3 8 13 18}}
  {output 770 access_way_select {16 36 56 76}}
  {output 775 access_way_select {6}}
  {output 780 access_way_select {1 11 21 26 31 41 46 51 61 66 71}}
  {output 1000 access_way_select {22 62}}
  {output 1005 access_way_select {2 7 12 35 42 47 52 55}}
  {output 1010 access_way_select {37 77}}
  {output 1015 access_way_select {15 25 30 45 50 70 75}}
  {output 1020 access_way_select {27 32 40 67 72}}
  {output 1025 access_way_select {17 57 65}}
  {output 1030 access_way_select {0 5 10 20 60}}
  {output 440 access_way_word_fill {359}}
  {output 445 access_way_word_fill {71}}
  {output 460 access_way_word_fill {143 287 431 575}}
  {output 465 access_way_word_fill {503}}
  {output 490 access_way_word_fill {284-285}}
  {output 495 access_way_word_fill {215}}
  {output 500 access_way_word_fill {425}}
  {output 505 access_way_word_fill {427}}
  {output 515 access_way_word_fill {65 280 496}}
  {output 520 access_way_word_fill {67}}
  {output 525 access_way_word_fill {137 352 571}}
  {output 530 access_way_word_fill {136 139-141 282-283 428-429 500 568-569 572-573}}
  {output 535 access_way_word_fill {68 353-354 357 501}}
  {output 540 access_way_word_fill {64 69 209 281 355-356 424 497-499}}
  {output 545 access_way_word_fill {138 208 426}}
  {output 550 access_way_word_fill {66}}
  {output 555 access_way_word_fill {570}}
  {output 560 access_way_word_fill {212-213 286}}
  {output 570 access_way_word_fill {210-211}}
  {output 590 access_way_word_fill {70}}
  {output 600 access_way_word_fill {574}}
  {output 610 access_way_word_fill {142 502}}
  {output 615 access_way_word_fill {358 430}}
  {output 620 access_way_word_fill {214}}
  {output 660 access_way_word_fill {365}}
  {output 665 access_way_word_fill {295}}
  {output 670 access_way_word_fill {59 393 403 418}}
  {output 675 access_way_word_fill {0 185 362 364 399 409 411 515}}
  {output 680 access_way_word_fill {292 361 401 410 458 523}}
  {output 685 access_way_word_fill {50 76 78 84 114 177 179 237 299 306 317 329 331 345 348 360 366-368 372 379-380 383 389-391 395 397-398 444 450 481 507 522 524 557}}
  {output 690 access_way_word_fill {2 6 11 19 124 151 204 219 273 289 325 363 369 374 404-405 414 420 466 516 537 545 553}}
  {output 695 access_way_word_fill {12 28-29 57-58 77 79-80 85 106 129 131 145 149 154 162 176 187-188 199 233 242 259 265 272 275 307-308 314-315 323 333-334 349 351 370-371 373 376-378 381 385 388 392 396 402 406 412 419 421 423 452 465 473 487 490 521 525 528 535 539 543 558 561-562}}
  {output 700 access_way_word_fill {1 4-5 7-8 14 18 24 33 38 41 45 49 52-53 60 74-75 96 105 110 113 118 125 132 144 146 155 163 178 189 193 198 205 207 216-217 220-221 223 228 234 249 251 257 264 276 291 293-294 296-297 300 302 304 321 327 339 341 375 382 384 386-387 394 400 407-408 413 415-417 422 439 446 448 461 468 477 488-489 491-492 504 508 520 536 538 546-547 549 554 564}}
  {output 705 access_way_word_fill {31 36 51 61 63 72 82 90 95 115 119 123 127-128 135 150 158 160 171-172 175 182-183 191-192 202-203 230 238 247 274 277 279 301 303 342 347 350 437 443 447 475 480 483 510 527 548 555 563}}
  {output 710 access_way_word_fill {3 9-10 13 15-17 20-23 25-27 30 32 34-35 37 39-40 42-44 46-48 54-56 62 73 81 83 86-89 91-94 97-104 107-108 111-112 116-117 120-122 126 130 133-134 147-148 152-153 157 159 161 164-170 173-174 181 184 186 190 195-197 200-201 206 218 222 224-227 229 231-232 235-236 239 241 243-246 248 250 252-256 258 260 262-263 266-268 270-271 278 288 290 298 305 309-313 316 318-320 322 324 326 328 330 335 338 340 343-344 346 433-434 436 438 440-442 445 451 453-457 459 462-464 467 469-472 476 478-479 482 484-486 493-495 505-506 509 511-514 517-519 526 529-534 540-542 544 550-552 556 559-560 565 567}}
  {output 715 access_way_word_fill {109 156 180 194 240 261 269 332 336-337 432 435 449 460 474 566}}
  {output 1015 access_way_word_held {0-575}}
  {output 1010 data_ingress_wdb_read_p4 {0-4}}
  {output 1555 data_ingress_wdb_read_p4 {5}}
  {output 1110 data_mshr_fill_ready {}}
  {output 1660 data_pipe_stall_req {}}
  {input 360 mshr_data_fill {520}}
  {input 375 mshr_data_fill {521-522}}
  {input 385 mshr_data_fill {523}}
  {input 425 mshr_data_fill {532}}
  {input 665 mshr_data_fill {224 308 409}}
  {input 670 mshr_data_fill {17-18 31 47-48 54 62 97 104 109 116-117 120 126 133 148 156 159 172 182 186 206 210 216 219 223 225 227-228 236 240 242 244-245 250 252-254 281 288 296 298 304 312-313 316 392 395-396 398 400 411 416 420 423-424 430 434 439 444 454 463 469 496 502 518}}
  {input 675 mshr_data_fill {11 21 23-25 28-30 33-35 38 40 42 50 52 55-56 63-64 70 81 83 86-89 91-94 99-103 107-108 111-112 122 134 139 144 149 151 153 157-158 161-163 165-166 176 178 187-189 192 198 202 208-209 213 215 220 230 232 234 237-239 247 251 255 262 264 274 285-287 289 292 294-295 300 302 306 311 314 319-320 393-394 401-402 405 413-415 417 419 422 427 429 431-432 436 438 442 445-446 453 455 457-458 461 464-466 471 481 483-484 486 492-494 503-504 508 511-512 517 519}}
  {input 680 mshr_data_fill {39 43-45 51 59 69 71-73 82 90 95 98 115 119 121 123 127-128 130 135 140 142 145 152 160 164 167 173-175 183-184 193-194 211 214 229 231 246 258 261 263 266 277 279 318 322-323 326 397 403 407 440 443 462 470 478-479 482 485 500 507 515}}
  {input 685 mshr_data_fill {150 195 435}}
  {input 690 mshr_data_fill {16 61 96 222 248 375-376 384 408}}
  {input 695 mshr_data_fill {12 15 26 32 46 53 60 74-75 110 125 132 170 181 185 190 199-201 204-205 207 212 218 233 235 241 256 270 272-273 280 297 303 315 317 343 350 352 368 383 390 399 406 421 437 448 451-452 456 472 488 490 499 501 506 516}}
  {input 700 mshr_data_fill {9 13 20 22 41 49 57 68 77 79 85 105 113 118 129 136-138 141 146-147 154-155 168 180 191 197 217 243 249 259-260 267 269 276 278 283-284 290-291 309 325 338 344-345 349 353-356 362 364 370 374 380-381 385 389 391 412 425 428 449 460 473 477 480 487 491 495 498 510 514}}
  {input 705 mshr_data_fill {36-37 65-66 80 106 131 179 226 299 310 327 339 341 346 360 387 433 447 450 513}}
  {input 710 mshr_data_fill {257}}
  {input 715 mshr_data_fill {14 27 124 196 203 301 331 373 382 426 497 505}}
  {input 720 mshr_data_fill {10 19 58 143 171 265 307 328 334-337 340 342 348 357-359 372 388 404 441 459 468 476 489 509}}
  {input 725 mshr_data_fill {76 78 84 114 169 221 275 282 293 305 321 324 351 363 365-366 410 474}}
  {input 730 mshr_data_fill {1 7 347 378 418 475}}
  {input 735 mshr_data_fill {2 4 268}}
  {input 740 mshr_data_fill {329 367 369}}
  {input 745 mshr_data_fill {5 177 330 332 377 379}}
  {input 750 mshr_data_fill {0 8 67 371 386 467}}
  {input 755 mshr_data_fill {6 361}}
  {input 770 mshr_data_fill {271}}
  {input 775 mshr_data_fill {333}}
  {input 805 mshr_data_fill {3}}
  {input 875 mshr_data_fill {524-531}}
  {input 1030 pipe_data_cmd_p3 {1-12 26-30}}
  {input 1065 pipe_data_cmd_p3 {86}}
  {input 1095 pipe_data_cmd_p3 {79-85}}
  {input 1105 pipe_data_cmd_p3 {0}}
  {input 1170 pipe_data_cmd_p3 {24}}
  {input 1200 pipe_data_cmd_p3 {13}}
  {input 1235 pipe_data_cmd_p3 {15}}
  {input 1340 pipe_data_cmd_p3 {18}}
  {input 1350 pipe_data_cmd_p3 {19}}
  {input 1355 pipe_data_cmd_p3 {20}}
  {input 1360 pipe_data_cmd_p3 {17}}
  {input 1365 pipe_data_cmd_p3 {16}}
  {input 1505 pipe_data_cmd_p3 {14 23}}
  {input 1520 pipe_data_cmd_p3 {21}}
  {input 1530 pipe_data_cmd_p3 {25}}
  {input 1535 pipe_data_cmd_p3 {31}}
  {input 1540 pipe_data_cmd_p3 {32}}
  {input 1545 pipe_data_cmd_p3 {22}}
  {input 1555 pipe_data_cmd_p3 {77-78}}
  {input 1560 pipe_data_cmd_p3 {75}}
  {input 1570 pipe_data_cmd_p3 {76 87}}
  {input 1630 pipe_data_cmd_p3 {41-46}}
  {input 1635 pipe_data_cmd_p3 {47-48}}
  {input 1640 pipe_data_cmd_p3 {49-74}}
  {input 1655 pipe_data_cmd_p3 {33-40}}
  {input 1015 pipe_stall {}}
  {input 1015 read_access_stage_p6 {12}}
  {input 1020 read_access_stage_p6 {0-11}}
  {input 950 write_access_word_p7 {0-575}}
}
dict set part_port_budgets sfl_data_read {
  {input 960 access_read_cmd_p4 {87}}
  {input 995 access_read_cmd_p4 {77-78}}
  {input 1020 access_read_cmd_p4 {0-30 33-74}}
  {input 1025 access_read_cmd_p4 {32}}
  {input 1030 access_read_cmd_p4 {31}}
  {input 1045 access_read_cmd_p4 {79-86}}
  {input 1070 access_read_cmd_p4 {75-76}}
  {output 935 data_err_event {86}}
  {output 955 data_err_event {85}}
  {output 960 data_err_event {1-2 13-14 28-39 43-84 87}}
  {output 965 data_err_event {0 3-4 8-12 15}}
  {output 1020 data_err_event {5-7 16-27 40-42 88}}
  {output 1055 data_err_event {89}}
  {output 1085 data_ingress_wdb_free_p5 {5}}
  {output 1120 data_ingress_wdb_free_p5 {0}}
  {output 1135 data_ingress_wdb_free_p5 {3}}
  {output 1140 data_ingress_wdb_free_p5 {2 4}}
  {output 1145 data_ingress_wdb_free_p5 {1}}
  {output 970 data_rsp_push_p6 {0-533}}
  {output 1070 data_rsp_push_valid_p6 {}}
  {output 970 data_wbb_data_p6 {0-583}}
  {output 1170 data_wbb_data_p6 {588}}
  {output 1215 data_wbb_data_p6 {589}}
  {output 1235 data_wbb_data_p6 {586-587}}
  {output 1280 data_wbb_data_p6 {585}}
  {output 1305 data_wbb_data_p6 {584}}
  {input 500 group_read_word_p5 {539 1115 1691 2267}}
  {input 505 group_read_word_p5 {544 551 1120 1127 1696 1706 2272 2282}}
  {input 510 group_read_word_p5 {448 1024 1600 2176}}
  {input 515 group_read_word_p5 {537 545 549 554 1113 1121 1125 1130 1689 1697 1701 2265 2273 2277}}
  {input 520 group_read_word_p5 {543 552 560 1119 1128 1136 1695 1704 1712 2271 2280 2288}}
  {input 525 group_read_word_p5 {36 450 465 536 1026 1041 1112 1617 1688 1703 1764 2193 2264 2279}}
  {input 530 group_read_word_p5 {40 449 616 1025 1107 1110 1123 1601 1638 1680 1683 2177 2194 2214 2256 2259}}
  {input 535 group_read_word_p5 {8 11 19-20 22-23 27 38-39 58 464 466 470 476 482-485 487 531-535 541 547 573 584-585 595-596 603 611 613 634 1040 1042 1046 1052 1058-1061 1063 1108-1109 1111 1117 1149 1157 1161 1178 1180 1187 1189 1194 1196 1199 1202-1203 1205-1206 1618 1622 1628 1630 1684-1687 1693 1699 1725 1733 1739 1750-1751 1754 1756 1766-1767 1770 1772 1774-1775 1778-1779 1781-1782 2198 2204 2206 2260-2263 2269 2275 2301}}
  {input 540 group_read_word_p5 {4 15 30 33-34 43 63 68 320 440 452-453 468 474 479 514 518-521 523 526-527 572 580 591 606 609 619 639 644 896 1016 1028-1029 1044 1050 1055 1090 1094-1097 1099 1102-1103 1148 1158 1170 1188 1193 1198 1200-1201 1472 1609 1620 1623 1633 1670-1673 1675 1678-1679 1724 1734 1746 1762 1769 1776-1777 2048 2185 2196 2199 2209 2246-2249 2251 2254-2255 2300}}
  {input 545 group_read_word_p5 {12 14 29 32 62 64 67 69 175 313 454-455 486 499 529 577 588 590 605 608 612 636 638 640 643 645 751 889 1030-1031 1062 1075 1105 1153 1173 1209 1211 1327 1465 1590 1596 1599 1602 1606-1608 1627 1640 1681 1749 1768 1785 1787 1903 2041 2166 2172 2175 2178 2182-2184 2203 2216 2257}}
  {input 550 group_read_word_p5 {5 9 13 35 42 46 50 53 60 70 164 285 295 336 425 433 435 437 443 446 458 461-462 467 469 473 480 489 515-517 524 528 530 558 581 589 618 622-623 626-627 629 646 740 861 871 912 946 1001 1009 1011 1013 1019 1022 1034 1037-1038 1043 1045 1049 1056 1065 1091-1093 1100 1104 1106 1134 1163 1172 1190 1192 1204 1316 1437 1444 1574 1577 1591 1597 1610 1613-1614 1616 1619 1621 1624 1632 1667-1668 1708-1709 1737 1748 1763 1765 1771 1780 1791 1892 2013 2020 2108 2150 2153 2167 2173 2186 2189-2190 2192 2195 2197 2200 2208 2212 2243-2244 2284-2285}}
  {input 555 group_read_word_p5 {6 26 28 37 44-45 47-48 51 54-55 65-66 216 296 298 370 380-381 383 394 398 400 417 457 471 478 495 500 542 563 566 582 587 598-599 601-602 604 610 614-615 620-621 624 630-631 635 641-642 792 872 874 956-957 959 970 974 976 993 1014 1033 1047 1054 1071 1076 1118 1139 1160 1169 1171 1174-1175 1177 1179 1182 1186 1191 1195 1210 1214-1215 1375 1402 1476 1480 1490 1522 1532-1533 1535 1539 1546 1550 1575 1634-1637 1639 1665 1674 1705 1716-1718 1720 1726 1732 1736 1740 1745 1747 1755 1758 1761 1786 1790 1796 1951 1978 2052 2056 2066 2098 2109 2111 2115 2122 2126 2151 2210-2211 2213 2215 2241 2250 2281 2292-2293 2296 2302}}
  {input 560 group_read_word_p5 {7 18 31 41 49 59 71 250 270-272 309 321-323 325-328 363 367 369 387 406-407 426 430 436 438 442 451 456 475 481 488 497 538 583 594 600 607 617 625 647 826 846-848 885 897-899 901-904 939 943 945 963 982-983 1002 1006 1012 1018 1027 1032 1051 1057 1064 1073 1114 1156 1164 1166-1167 1176 1181 1185 1212-1213 1219-1221 1410 1418-1419 1473-1475 1477-1479 1515 1525 1558-1559 1572 1579 1592 1594 1604-1605 1626 1631 1648 1666 1713 1742-1743 1757 1788-1789 1795 1797 1986 1994-1995 2049-2051 2053-2055 2091 2101 2134-2135 2148 2155 2165 2168 2170 2180-2181 2202 2207 2224 2242 2289}}
  {input 565 group_read_word_p5 {1 52 56-57 92 190 195-197 213 252 255 264 300 307-308 310-312 333-335 342 344 361 368 385 413 421 444 447 493 510 512 525 586 597 628 632-633 668 766 771-773 789 828 831 840 876-877 882-884 886-888 909-911 918 920 937 944 953 961 966 989 997 1015 1020 1023 1048 1053 1069 1086 1088 1101 1133 1162 1168 1184 1216 1244 1314 1343 1351 1365 1369 1379 1415 1452-1453 1464 1485-1488 1496 1507 1512-1513 1573 1589 1595 1625 1643 1651 1669 1682 1729 1741 1744 1760 1792 1820 1890 1919 1927 1941 1945 1955 1975 1991 2028-2030 2036 2039-2040 2061-2064 2072 2083 2088-2089 2096 2105 2149 2161 2163 2171 2201 2217 2219 2227 2245 2252 2258}}
  {input 570 group_read_word_p5 {3 21 125 154 162 167 170 172-174 180 182 184 187-188 192-194 200 222 239 241 243 245 248 251 256 261-262 269 292 299 301-306 314 319 330 337-338 356-357 364 372 375 377 382 390 396 399 418-419 422 439 445 472 477 505 556-557 559 579 699 703 730 738 743 746 748-750 756 758 760 763-764 768-770 776 798 815 817 819 821 824 827 832 837-838 845 868 875 878-881 890 895 906 913-914 932-933 940 948 951 958 972 975 994-995 998-999 1021 1081 1098 1132 1135 1141 1150 1165 1217 1222 1275 1279 1311 1322 1324-1326 1373 1395 1397 1399-1400 1403 1406 1411 1447-1448 1451 1454-1456 1458-1460 1463 1466 1469 1471 1482 1508-1509 1516 1520 1527 1529-1530 1534 1537 1542 1557 1570-1571 1584-1585 1587 1598 1641-1642 1676 1702 1707 1710 1715 1793 1798 1853 1887 1898 1900-1902 1949 1971 1973 1976 1979 1982 1987 2023-2024 2027 2031-2035 2042-2043 2045 2047 2058 2084-2085 2092 2103 2106 2110 2113 2118 2133 2144 2146-2147 2160 2174 2218 2228 2270 2278 2283 2286 2291}}
  {input 575 group_read_word_p5 {17 25 122 124 144 158 161 166 176-177 185-186 206 223 225-226 232-233 235 237 246 265 280 284 290-291 293-294 315 318 341 347-348 350-351 362 365 384 393 397 401 408 412 416 423 441 503-504 511 513 522 553 564-565 568 574 576 593 697 720 734 737 742 752-753 761-762 782 799 801-802 808-809 811 813 822 841 856 860 866-867 869-870 891 894 900 917 923-924 926-927 938 941 949 960 968-969 973 977 984-985 988 992 1017 1079-1080 1087 1089 1129 1137 1140 1142 1144 1152 1197 1207 1218 1223 1270-1271 1273 1307-1308 1317 1323 1341 1357 1368 1372 1383-1385 1387 1401 1405 1409 1420 1436 1450 1457 1467 1470 1481 1483 1492 1498 1514 1517 1521 1545 1549 1552-1553 1560 1564 1568-1569 1581 1586 1588 1644 1647 1650 1652 1654 1661 1694 1698 1753 1773 1783 1794 1799 1846-1847 1850 1852 1883-1884 1893 1899 1917 1933 1944 1948 1959-1961 1963 1977 1981 1985 1996 2012 2026 2037 2046 2057 2059 2068 2074 2090 2093 2097 2121 2125 2128-2129 2136 2140 2145 2154 2157 2162 2164 2220 2223 2226 2230 2237 2240 2274 2294}}
  {input 580 group_read_word_p5 {10 24 61 82 85 96-97 100-101 108 114 117 131 148 150-151 160 178 183 198 202 204 236 238 242 247 258 266-267 324 349 354 373 376 379 392 403 409 411 414 420 427 496 540 561 571 592 637 658 661 672-673 676-677 684 690 693 707-708 710 724 726-727 736 754 759 774 778 780 812 814 818 823 834 839 842-843 925 930-931 952 955 979 987 990 996 1003 1072 1116 1147 1159 1183 1208 1237 1253 1260 1267 1281-1282 1284 1286 1298 1301 1309 1315 1371 1422-1424 1431 1461 1491 1494 1519 1526 1528 1531 1540 1555-1556 1563 1566 1578 1603 1629 1649 1664 1690 1735 1738 1752 1759 1784 1813 1829 1836 1843 1857-1858 1874 1877 1885 1891 1928 1947 1997-2000 2007 2065 2067 2070 2095 2102 2104 2107 2116 2131-2132 2139 2142 2158 2179 2205 2225 2266}}
  {input 585 group_read_word_p5 {16 72 84 90 93-94 153 169 191 199 207 209-210 217 227-230 234 240 253-254 259 263 283 289 316 331 343 345 355 360 395 459 463 490-491 548 567 648 660 666 669-670 679 729 745 767 775 783 785-786 793 803-806 810 816 829-830 835 859 865 892-893 907 916 919 921 936 971 1035 1039 1066-1067 1124 1131 1143 1238 1242 1245-1246 1255 1258 1265 1277 1294 1319 1340 1342 1347-1349 1352 1376 1391 1404 1407 1413-1414 1416 1421 1462 1489 1511 1524 1541 1547 1562 1565 1582 1645 1662 1677 1731 1814 1818 1821-1822 1834 1841 1870 1895 1916 1918 1923-1925 1952 1967 1980 1983 1989-1990 1992-1993 2038 2044 2087 2100 2117 2123-2124 2138 2141 2221 2238 2253}}
  {input 590 group_read_word_p5 {0 123 127-128 159 165 168 181 189 205 211-212 221 244 257 317 329 332 340 378 391 405 432 550 555 650 665 694 700-701 704 711 731-732 735 741 744 747 757 765 781 787-788 796-797 820 825 833 905 908 915 954 967 981 1005 1008 1010 1068 1078 1122 1126 1155 1226 1241 1249 1274 1276 1280 1287 1296 1306 1332 1334 1336 1339 1344-1346 1367 1374 1393 1408 1412 1417 1446 1468 1523 1543-1544 1548 1551 1554 1561 1593 1653 1657 1711 1727-1728 1825 1851 1855-1856 1872 1882 1894 1908 1910 1912 1914-1915 1920-1922 1934 1943 1950 1969 1974 1984 1988 2008 2021-2022 2079 2099 2119-2120 2127 2130 2137 2169 2229 2233 2268 2287 2303}}
  {input 595 group_read_word_p5 {2 87 91 115 118-119 121 137-138 141 155-156 163 171 179 220 231 249 268 278 339 346 358 429 434 460 492 498 502 509 546 578 663 667 691 695 698 702 705 713-714 716-717 722 739 755 807 844 854 922 934 964 1036 1074 1085 1243 1248 1266 1269 1278 1283 1292 1300 1310 1313 1318 1328-1330 1337-1338 1350 1356 1358 1370 1377 1388-1390 1398 1427 1429 1432 1442-1443 1445 1493 1499-1503 1536 1538 1583 1612 1655-1656 1663 1692 1819 1824 1842 1845 1849 1859 1868 1876 1886 1888-1889 1904-1906 1911 1913 1926 1930 1932 1946 1953-1954 1962 1964-1966 1970 2003 2005 2018-2019 2069 2075-2078 2112 2114 2159 2188 2231-2232 2239}}
  {input 600 group_read_word_p5 {73 103 105-106 110-113 116 129-130 132 134 140 143 146 149 157 219 279 282 286 353 374 388-389 404 410 428 649 656 662 664 681-682 686-689 692 706 719 725 733 795 855 858 862 929 947 950 965 980 986 1004 1228 1232 1234 1236 1239-1240 1252 1257 1262-1263 1302-1303 1312 1321 1335 1354 1378 1386 1394 1426 1495 1497 1567 1611 1721 1723 1804 1810 1812 1815 1828 1831 1833 1838-1839 1860 1862 1878-1879 1881 1896-1897 1957 2002 2017 2071 2073 2082 2143 2187 2295 2297 2299}}
  {input 605 group_read_word_p5 {86 104 142 145 152 208 214-215 224 273 276 359 371 415 494 506-507 562 570 575 657 680 718 721 728 784 790 800 849 852 873 935 991 1070 1082-1083 1138 1146 1151 1224 1229-1230 1233 1259 1305 1320 1353 1359 1361-1364 1380-1382 1392 1435 1440-1441 1484 1506 1615 1700 1719 1800 1805-1806 1835 1909 1929 1935 1937-1940 1956 1958 1968 2011 2016 2060 2191 2276}}
  {input 610 group_read_word_p5 {74 89 99 135 260 297 386 402 424 431 501 675 709 791 836 962 978 1000 1007 1077 1154 1285 1333 1396 1433 1510 1730 1802 1817 1863 1972 2006 2009 2086}}
  {input 615 group_read_word_p5 {95 126 203 218 274-275 277 671 696 779 794 850-851 853 1247 1272 1289-1291 1293 1295 1331 1430 1504 1801 1823 1854 1865-1867 1869 1873 1907 2080}}
  {input 620 group_read_word_p5 {76 80 88 98 201 288 569 652 654 674 777 864 1145 1225 1264 1268 1297 1428 1434 1438 1449 1505 1580 1714 1808 1816 1840 1844 1871 1880 1936 1942 2004 2010 2014 2025 2081 2156 2290}}
  {input 625 group_read_word_p5 {77-78 81 83 107 133 281 653 659 678 683 857 1254 1256 1299 1304 1360 1366 1425 1646 1658-1659 1722 1809 1832 1837 1861 1875 2001 2222 2234-2235 2298}}
  {input 630 group_read_word_p5 {352 928 1251 1261 1355 1439 1518 1576 1827 1931 2015 2094 2152}}
  {input 635 group_read_word_p5 {120 136 139 508 712 715 1084 1231 1250 1807 1826 1848}}
  {input 640 group_read_word_p5 {109 147 685 723 1830}}
  {input 645 group_read_word_p5 {102 655 1235 1811}}
  {input 650 group_read_word_p5 {79 287 366 863 942 1660 2236}}
  {input 655 group_read_word_p5 {1288 1864}}
  {input 660 group_read_word_p5 {651 1227}}
  {input 675 group_read_word_p5 {75 1803}}
  {input 710 ingress_wdb_rdata {16-19}}
  {input 720 ingress_wdb_rdata {66-67 70-71}}
  {input 725 ingress_wdb_rdata {64-65 68-69}}
  {input 730 ingress_wdb_rdata {8-9 12-13 20 22-23 26-27 30-31 34-35 38-39 42-43 46-47 50-51 54-55 58-59 62-63}}
  {input 735 ingress_wdb_rdata {10-11 14-15 21 24-25 28-29 32-33 36-37 40-41 44-45 48-49 52-53 56-57 60-61}}
  {input 745 ingress_wdb_rdata {7}}
  {input 755 ingress_wdb_rdata {0-6 72-583}}
  {input 1015 pipe_stall {}}
  {output 960 read_access_stage_p6 {0-11}}
  {output 965 read_access_stage_p6 {12}}
  {output 1065 read_write_line_p6 {7}}
  {output 1080 read_write_line_p6 {117}}
  {output 1085 read_write_line_p6 {53 121 145 177-178 377}}
  {output 1090 read_write_line_p6 {1 179}}
  {output 1095 read_write_line_p6 {245}}
  {output 1105 read_write_line_p6 {3 207 373}}
  {output 1110 read_write_line_p6 {5 86 129 181 183 185 244 418 474 516}}
  {output 1115 read_write_line_p6 {2 6 57 72 78 85 131 246 314 376 437 517}}
  {output 1120 read_write_line_p6 {4}}
  {output 1125 read_write_line_p6 {0}}
  {output 1130 read_write_line_p6 {9 83 113 122 125 182 186 202 241 293 361 393 403}}
  {output 1135 read_write_line_p6 {73 75 82 91 93 114 118 128 138-139 141-142 148 154-155 167 187 191 194-195 200-201 219 230 233 242-243 247 251 256 265 290 297 313 316-319 327 331 347 374-375 381 383 387 392 399 408 423 426 434-436 438 440 442 445-446 449 467 513}}
  {output 1140 read_write_line_p6 {87 126 156 158 160-161 189 298 306-307 309 333 384 448}}
  {output 1145 read_write_line_p6 {353}}
  {output 1155 read_write_line_p6 {12 15 37 40 47 61 66 68 74 76 79 84 94 98-99 101-102 105-106 132 136-137 140 143-144 146-147 150 152 162-163 165 169 171 176 193 204-206 212 218 226-229 235 249-250 254-255 257 264 266 273 275-276 308 321-322 328 335 339 342 346 352 354-355 357 360 369 379 386 395 404 406 410 414 421-422 433 439 452 482-483}}
  {output 1160 read_write_line_p6 {8 13 16 19 23 26-31 38-39 41 45 52 54 59 63 69-71 77 80-81 88-90 92 95-97 100 103-104 107 109-112 115-116 119-120 123 127 130 133-135 149 151 153 157 159 164 166 168 170 172-175 180 184 188 190 192 196-199 203 208-211 213-217 220 222 224-225 231 234 236-240 248 252-253 258-262 267-272 274 277-279 281-282 284-287 291-292 294-296 299-305 310-312 315 320 323-326 329-330 332 334 336-338 340-341 343-345 348-351 356 358-359 362-367 370-372 378 380 382 385 388-391 394 396-398 400-402 405 407 409 411-413 415 417 419-420 424-425 427-431 441 443-444 447 450-451 453-456 475 489-490 492-493 495 500 515 519}}
  {output 1165 read_write_line_p6 {21 25 36 108 124 221 223 232 263 280 283 288-289 368 416 432 469 477 494 506 510}}
  {output 1170 read_write_line_p6 {33}}
  {output 1175 read_write_line_p6 {10 17 49}}
  {output 1180 read_write_line_p6 {14 20 22 24 32 35 43 46 50-51 55 58 60 62 65 67 457-458 460-462 465 468 476 484 486-488 491 496-497 501 514 518}}
  {output 1185 read_write_line_p6 {11 18 34 42 44 48 56 459 463-464 466 470-473 478-479 485 498-499 502-503 505 507-509 511}}
  {output 1190 read_write_line_p6 {64 480-481 504 512}}
  {output 1035 read_write_valid_p6 {}}
}
dict set part_port_budgets sfl_data_way_group {
  {input 1335 access_group_addr_fill {0-7}}
  {input 975 access_group_addr_held {0-7}}
  {input 965 access_group_addr_p4 {0-7}}
  {input 965 access_group_addr_p7 {0-7}}
  {input 970 access_group_read_p4 {12}}
  {input 995 access_group_read_p4 {0}}
  {input 1000 access_group_read_p4 {1}}
  {input 1050 access_group_read_p4 {4-11}}
  {input 1065 access_group_read_p4 {2-3}}
  {input 960 access_group_select {0}}
  {input 965 access_group_select {5 10}}
  {input 970 access_group_select {17}}
  {input 975 access_group_select {15}}
  {input 980 access_group_select {2 7 12}}
  {input 1200 access_group_select {1 11}}
  {input 1205 access_group_select {6}}
  {input 1210 access_group_select {16}}
  {input 1530 access_group_select {3 8 13 18-19}}
  {input 1535 access_group_select {4 9 14}}
  {input 1265 access_group_word_fill {240}}
  {input 1270 access_group_word_fill {9-10 16 22-23 27 39-40 46 54 83 86 91 97 99 101 104 109 116-117 120 122 126 133 147 156 161 164 167 170 173-174 180 186 190 194 218 222 226 232 235 239 241 243-244 252 255-256 258 260-261 266 268-270 305 311-312 318-320 322 328 330 332 335-337 340 344 432 435-436 438 440-441 445 449 451 454-456 459-460 462-464 467 469-470 472 474 476 478-479 484-485 493-494 506 509 511 517 541-542 544 550 552 565-566}}
  {input 1275 access_group_word_fill {3 13 15 17 20-21 25-26 30-32 34-37 42-44 47-48 51 55-56 61-63 72-73 81-82 87-90 92-95 98 100 102-103 107-108 111-112 115 119 121 123 127-128 130 134-135 148 150 152-153 157-160 165-166 168-169 171-172 175 181-184 191-192 195-197 200-202 206 224-225 227 229-231 236 245-248 250 253-254 262-263 267 271 274 277-279 288 290 298 301 303 309-310 313 316 324 326 338 342-343 346-347 350 433-434 437 442-443 447 453 457 471 475 480 482-483 486 495 505 510 512-514 518-519 526-527 529-534 540 548 551 555-556 559-560 563 567}}
  {input 1280 access_group_word_fill {7-8 45 53 74 96 132 178 189 193 198 203 216-217 220 223 238 249 257 264 296-297 321 407-408 416 422 439 448 461 492 504 549 564}}
  {input 1285 access_group_word_fill {1 4-5 12 14 18 24 29 33 38 41 49 52 60 75 77 79 85 105-106 110 113 118 125 129 144-146 149 154-155 162-163 176 188 199 205 207 221 228 233-234 242 251 259 265 272 275-276 291 293-294 300 302 304 307-308 314-315 323 327 333 339 341 349 370 375-378 381-382 384-388 394 396 400 402 406 412-413 415 417 421 423 446 452 465 468 473 477 488-489 491 508 520-521 525 528 535-536 538-539 543 546-547 554 558 561-562}}
  {input 1290 access_group_word_fill {6 28 57-58 80 131 187 204 273 334 351 371 373 392 405 419 487 490 545 553}}
  {input 1295 access_group_word_fill {2 11 19 50 84 114 124 151 177 179 219 289 299 317 325 329 331 348 360 363 366-369 372 374 380 389-391 397 404 414 420 444 466 481 507 516 522 524 537 557}}
  {input 1300 access_group_word_fill {76 78 237 292 306 345 379 383 395 398 410 450 458 523}}
  {input 1305 access_group_word_fill {185 361-362 399 401 409}}
  {input 1310 access_group_word_fill {0 59 364 393 403 411 418 515}}
  {input 1320 access_group_word_fill {295}}
  {input 1325 access_group_word_fill {365}}
  {input 1360 access_group_word_fill {214}}
  {input 1365 access_group_word_fill {358}}
  {input 1370 access_group_word_fill {142 430 502}}
  {input 1380 access_group_word_fill {574}}
  {input 1395 access_group_word_fill {70}}
  {input 1410 access_group_word_fill {210-211}}
  {input 1420 access_group_word_fill {212-213 286}}
  {input 1425 access_group_word_fill {570}}
  {input 1430 access_group_word_fill {66}}
  {input 1435 access_group_word_fill {138 208 426}}
  {input 1440 access_group_word_fill {64 69 209 355 424 497-499}}
  {input 1445 access_group_word_fill {68 281 353 356-357 501}}
  {input 1450 access_group_word_fill {136 140-141 282-283 354 428-429 500 568 573}}
  {input 1455 access_group_word_fill {137 139 352 569 571-572}}
  {input 1460 access_group_word_fill {67}}
  {input 1465 access_group_word_fill {65 496}}
  {input 1470 access_group_word_fill {280}}
  {input 1475 access_group_word_fill {427}}
  {input 1480 access_group_word_fill {425}}
  {input 1485 access_group_word_fill {215}}
  {input 1490 access_group_word_fill {284-285}}
  {input 1520 access_group_word_fill {143 287 431 503}}
  {input 1525 access_group_word_fill {575}}
  {input 1535 access_group_word_fill {71}}
  {input 1545 access_group_word_fill {359}}
  {input 965 access_group_word_held {0-575}}
  {output 1320 group_read_word_p5 {75}}
  {output 1345 group_read_word_p5 {79 136 508}}
  {output 1350 group_read_word_p5 {287 366}}
  {output 1355 group_read_word_p5 {83 102 109 147}}
  {output 1360 group_read_word_p5 {98}}
  {output 1365 group_read_word_p5 {120 139 203}}
  {output 1370 group_read_word_p5 {95 99 281 352 424}}
  {output 1375 group_read_word_p5 {77 81 104 107 133 152 201 208 273 288 297 494 506-507 562 570}}
  {output 1380 group_read_word_p5 {73 76 78 80 88 110-112 116 145 214 274 276 282 286 353 415 428 569}}
  {output 1385 group_read_word_p5 {87 91 105 126 137-138 140-141 143 179 218 275 277-278 358 460}}
  {output 1390 group_read_word_p5 {2 74 89 135 181 212 215 244 260 386 391 402 431 501 575}}
  {output 1395 group_read_word_p5 {72 93-94 113 128 142 168 207 209-211 224 228 230 234 240 283 289 316 332 359 371 389 395 410 463 548}}
  {output 1400 group_read_word_p5 {82 84 86 90 96 100 103 106 108 114-115 117 130 132 134 146 149-151 153 157 160 163 169 202 219 229 238 242 279 343 345 349 354 374 376 379 388 403-404 411 414 459 540 567 571}}
  {output 1405 group_read_word_p5 {0 85 97 101 118-119 121-122 124 129 131 148 155 158 161 165-166 171 176-178 183 185 198 204 225-226 231-233 235-237 246 249 257 265 268 284 290-291 329 339-341 346-348 350-351 362 384 392-393 409 434 441 492 498 503-504 509 511 546}}
  {output 1410 group_read_word_p5 {3 123 127 144 154 156 159 167 170 172-174 180 182 184 186-187 189 192-194 205-206 220-222 239 241 243 253 256 259 261-262 280 293-294 299 303-305 314-315 317-319 330-331 357 364-365 372 375 378 396-397 399 401 405 408 412 416 418-419 429 432 502 505 550 555 559}}
  {output 1415 group_read_word_p5 {56 92 125 162 188 190-191 195-197 199-200 213 217 227 245 247-248 251-252 254-255 263-264 269 300-302 306-308 311-312 333 335 337 344 355-356 360-361 368 377 382 385 390 413 421 477 490-491 493 510 512 525}}
  {output 1420 group_read_word_p5 {7 10 16 24 31 61 258 266-267 270-272 309-310 321-323 325-327 334 342 363 367 369 373 420 427 430 436 451 496-497 538 561}}
  {output 1425 group_read_word_p5 {17 25 45 55 65-66 71 216 223 250 298 324 328 338 383 387 394 398 400 406-407 417 423 426 442 495 500 513 522 542 553 563-566 568}}
  {output 1430 group_read_word_p5 {13 52 70 164 285 292 295-296 336 370 380-381 422 425 435 439 445-446 458 461-462 467 469 472-473 480 515-517 530 556-558 574}}
  {output 1435 group_read_word_p5 {1 12 21 29 32 57 60 64 69 175 313 433 437-438 443-444 447 454-455 488-489 499 524 529}}
  {output 1440 group_read_word_p5 {4 6 14-15 18 30 33-34 41 43 48-49 59 62-63 67-68 320 440 452-453 456 468 471 474-475 479 481 514 518-521 523 526-527 572}}
  {output 1445 group_read_word_p5 {8 19 22-23 26-28 39 44 46 51 54 58 457 464 476 478 482-483 485 487 541}}
  {output 1450 group_read_word_p5 {5 9 11 20 35 37-38 40 42 47 50 53 449 466 470 484 528 531-535 547 573}}
  {output 1455 group_read_word_p5 {36 450 465 486 536}}
  {output 1460 group_read_word_p5 {552 560}}
  {output 1465 group_read_word_p5 {537 543}}
  {output 1470 group_read_word_p5 {448 545 549}}
  {output 1475 group_read_word_p5 {544 551}}
  {output 1480 group_read_word_p5 {539 554}}
  {input 1015 pipe_stall {}}
  {input 950 write_group_word_p7 {0-575}}
}
dict set part_port_budgets sfl_data_write {
  {input 790 read_write_line_p6 {480-481 512}}
  {input 795 read_write_line_p6 {18 42 44 48 56 64 459 463 466 471-473 478-479 485 502 504-505 508-509 511}}
  {input 800 read_write_line_p6 {11 14 20 22 24 32 34-35 43 46 50-51 55 58 60 62 65 67 457-458 460-462 464-465 468 470 476 484 486-488 491 496-499 501 503 507 514 518}}
  {input 805 read_write_line_p6 {10 17 49}}
  {input 815 read_write_line_p6 {21 25 33 36 263 289 469 494 506 510}}
  {input 820 read_write_line_p6 {8 16 19 23 26-31 38-39 41 45 52 59 63 69-71 80-81 88-90 92 95-97 100 104 107-112 116 119-120 123-124 127 133-135 149 157 159 164 166 168 170 172-175 180 184 188 190 192 197-199 203 208-211 213-217 220-225 231-232 234 236-240 248 252-253 258-259 261-262 267 270 272 274 277-288 292 294-296 299-301 303-305 310-312 315 320 323 326 332 334 336 338 340-341 343-345 351 356 358-359 362-368 370-372 382 389-391 394 398 400-402 405 409 411-413 416-417 419-420 424 427-432 441 443-444 447 453-456 477 490 492-493 500 515 519}}
  {input 825 read_write_line_p6 {12-13 15 37 40 47 54 61 66 68 74 76-77 79 84 94 98-99 101-103 105-106 115 130 132 136-137 140 143-144 146-147 150-153 162-163 165 169 171 176 193 196 204-206 212 218 226-229 235 249-250 254-255 257 260 264 266 268-269 271 273 275-276 291 302 308 321-322 324-325 328-330 335 337 339 342 346 348-350 352 354-355 357 360 369 378-380 385-386 388 395-397 404 406-407 410 414-415 421-422 425 433 439 450-452 475 482-483 489 495}}
  {input 840 read_write_line_p6 {87 298 353 448}}
  {input 845 read_write_line_p6 {73 75 82 91 93 118 126 128 138-139 141-142 148 154-156 158 160-161 187 189 191 194-195 200 219 230 233 242-243 247 251 256 265 297 306-307 309 313 316-319 327 331 333 347 374-375 381 383-384 387 408 423 426 434-436 440 442 445-446 449}}
  {input 850 read_write_line_p6 {9 83 113-114 122 125 167 182 186 201-202 241 290 293 361 392-393 399 403 438 467 513}}
  {input 855 read_write_line_p6 {0}}
  {input 860 read_write_line_p6 {4}}
  {input 865 read_write_line_p6 {2 6 57 376}}
  {input 870 read_write_line_p6 {5 72 78 85-86 131 183 185 244 246 314 437 474 516-517}}
  {input 875 read_write_line_p6 {3 129 181 207 373 418}}
  {input 885 read_write_line_p6 {245}}
  {input 890 read_write_line_p6 {1}}
  {input 895 read_write_line_p6 {53 121 145 177 179 377}}
  {input 900 read_write_line_p6 {117 178}}
  {input 920 read_write_line_p6 {7}}
  {input 945 read_write_valid_p6 {}}
  {output 1030 write_way_word_p7 {0-575}}
}
# END GENERATED PART BUDGETS sfl_data_array
# BEGIN GENERATED PART BUDGETS sfl_axi_master
# Written by syn/port_budget.py --parent sfl_axi_master from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_axi_reader {
  {output 560 axi_araddr {0-47}}
  {output 560 axi_arburst {0-1}}
  {output 560 axi_arcache {0-3}}
  {output 560 axi_arid {0-5}}
  {output 560 axi_arlen {0-7}}
  {output 560 axi_arprot {0-2}}
  {input 560 axi_arready {}}
  {output 560 axi_arsize {0-2}}
  {output 560 axi_arvalid {}}
  {output 1125 axi_mshr_accept_tag {5}}
  {output 1135 axi_mshr_accept_tag {4}}
  {output 1145 axi_mshr_accept_tag {0-1}}
  {output 1160 axi_mshr_accept_tag {2-3}}
  {output 1070 axi_mshr_accept_valid {}}
  {output 815 axi_mshr_read_req_ready {}}
  {output 810 axi_mshr_read_rsp {350-449}}
  {output 815 axi_mshr_read_rsp {1-349}}
  {output 820 axi_mshr_read_rsp {450-519}}
  {output 845 axi_mshr_read_rsp {520}}
  {output 850 axi_mshr_read_rsp {0}}
  {output 1005 axi_mshr_read_rsp {526}}
  {output 1030 axi_mshr_read_rsp {523}}
  {output 1055 axi_mshr_read_rsp {525}}
  {output 1070 axi_mshr_read_rsp {524}}
  {output 1100 axi_mshr_read_rsp {521}}
  {output 1135 axi_mshr_read_rsp {522}}
  {output 1330 axi_mshr_read_rsp_valid {}}
  {input 560 axi_rdata {0-511}}
  {output 900 axi_read_err_event {45-83}}
  {output 920 axi_read_err_event {86}}
  {output 930 axi_read_err_event {43-44 84}}
  {output 940 axi_read_err_event {8-9}}
  {output 945 axi_read_err_event {16-21}}
  {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
  {output 1025 axi_read_err_event {5}}
  {input 560 axi_rid {0-5}}
  {input 560 axi_rlast {}}
  {output 560 axi_rready {}}
  {input 560 axi_rresp {0-1}}
  {input 560 axi_ruser {0-7}}
  {input 560 axi_rvalid {}}
  {input 1165 mshr_axi_read_req {0-2 4-18 20-34 36-47}}
  {input 1175 mshr_axi_read_req {3 19 35}}
  {input 855 mshr_axi_read_req_valid {}}
  {input 1525 mshr_axi_read_rsp_ready {}}
}
dict set part_port_budgets sfl_axi_writer {
  {output 560 axi_awaddr {0-47}}
  {output 560 axi_awburst {0-1}}
  {output 560 axi_awcache {0-3}}
  {output 560 axi_awid {0-5}}
  {output 560 axi_awlen {0-7}}
  {output 560 axi_awprot {0-2}}
  {input 560 axi_awready {}}
  {output 560 axi_awsize {0-2}}
  {output 560 axi_awvalid {}}
  {input 560 axi_bid {0-5}}
  {output 560 axi_bready {}}
  {input 560 axi_bresp {0-1}}
  {input 560 axi_bvalid {}}
  {output 830 axi_wbb_write_req_ready {}}
  {output 1025 axi_wbb_write_rsp {0}}
  {output 1230 axi_wbb_write_rsp {4 6}}
  {output 1245 axi_wbb_write_rsp {1-3}}
  {output 1250 axi_wbb_write_rsp {5}}
  {output 1205 axi_wbb_write_rsp_valid {}}
  {output 560 axi_wdata {0-511}}
  {output 560 axi_wlast {}}
  {input 560 axi_wready {}}
  {output 900 axi_write_err_event {43-56 58-59 61-83}}
  {output 920 axi_write_err_event {85}}
  {output 930 axi_write_err_event {57 60 84}}
  {output 935 axi_write_err_event {8-9}}
  {output 945 axi_write_err_event {16-21}}
  {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
  {output 560 axi_wstrb {0-63}}
  {output 560 axi_wuser {0-7}}
  {output 560 axi_wvalid {}}
  {input 760 wbb_axi_write_req {584-625}}
  {input 800 wbb_axi_write_req {0-583}}
  {input 960 wbb_axi_write_req {626-629}}
  {input 965 wbb_axi_write_req {630-631}}
  {input 515 wbb_axi_write_req_valid {}}
}
# END GENERATED PART BUDGETS sfl_axi_master
# END PART BUDGETS

set design [current_design]

# PART TOPS
# A part of a large unit takes the budgets of its own generated block.
set design_budgets {}
set design_budgeted 0
if { [dict exists $unit_port_budgets $design] } {
  set design_budgets [dict get $unit_port_budgets $design]
  set design_budgeted 1
} elseif { [dict exists $part_port_budgets $design] } {
  set design_budgets [dict get $part_port_budgets $design]
  set design_budgeted 1
}

# A unit laid out as its own top has its own clock tree, while its
# neighbours' flops sit on the same balanced tree as its own. Its port delays
# are therefore taken from the clock at one of its flops, so that the
# insertion delay of its tree is not counted as a hold margin on the inputs
# or as lost time on the outputs.
#
# all_registers also returns the clock pins of RAM macros, because they have
# setup and hold checks, and their tree can arrive later than the flops' at BC.
# The reference is the first clock pin whose cell is not a block.
proc sfl_register_clock_pin {} {
  foreach pin [all_registers -clock_pins] {
    if { ![[[[sta::sta_to_db_pin $pin] getInst] getMaster] isBlock] } {
      return $pin
    }
  }
  error "[current_design] has no flop to reference its port delays to"
}

set reference_args {}
if { $design_budgeted } {
  set reference_pin [sfl_register_clock_pin]
  set reference_args [list -reference_pin $reference_pin]
  puts "port delays of $design referenced to [get_full_name $reference_pin]"
}

set_input_delay -clock $clk_name -max $input_max {*}$reference_args $data_inputs
set_input_delay -clock $clk_name -min $input_min {*}$reference_args $data_inputs
set_output_delay -clock $clk_name -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock $clk_name -min $output_min {*}$reference_args [all_outputs]

# UNIT PORT BUDGETS
# A unit laid out as its own top meets other units, not the neighbour blocks,
# on most of its ports. Those ports get a share of the period taken from the
# synthesized timing of both sides, so that the driver's output delay, the
# route and the receiver's input delay add up to the period. The earliest
# input is still a flop's clock-to-output with no logic, and every driver in
# the slice must hold its output that long, so both minimum budgets are 35 ps.
# The slice's own ports keep the budgets above.
set unit_input_min 35
set unit_output_min -35

# A budget bit that is not a port of the top, or is a port of the other
# direction, was budgeted from other RTL. It stops a layout (make pnr sets
# SFL_BUDGET_CHECK to strict), and is counted in any other run, because a
# synthesis for port timing or a netlist is made before its budgets are.
set budgeted_bits 0
set unmatched {}
foreach budget $design_budgets {
  lassign $budget direction delay bus bits
  set names {}
  if { $bits == "" } {
    lappend names $bus
  }
  foreach run $bits {
    lassign [split $run -] first last
    if { $last == "" } {
      set last $first
    }
    for { set bit $first } { $bit <= $last } { incr bit } {
      lappend names "$bus\[$bit\]"
    }
  }
  set ports {}
  foreach name $names {
    set port [get_ports -quiet $name]
    if { [llength $port] == 1 && [get_property $port direction] == $direction } {
      lappend ports $port
    } else {
      lappend unmatched "$direction $name"
    }
  }
  if { [llength $ports] == 0 } {
    continue
  }
  incr budgeted_bits [llength $ports]
  if { $direction == "input" } {
    set_input_delay -clock $clk_name -max $delay {*}$reference_args $ports
    set_input_delay -clock $clk_name -min $unit_input_min {*}$reference_args $ports
  } else {
    set_output_delay -clock $clk_name -max $delay {*}$reference_args $ports
    set_output_delay -clock $clk_name -min $unit_output_min {*}$reference_args $ports
  }
}
if { $design_budgeted } {
  puts "port budgets of $design: $budgeted_bits bits set,\
    [llength $unmatched] not matched"
}
if { [llength $unmatched] > 0 } {
  set message "[llength $unmatched] budget bits of $design match no port of that\
    direction, regenerate the budgets (first: [lrange $unmatched 0 4])"
  if { [info exists ::env(SFL_BUDGET_CHECK)] && $::env(SFL_BUDGET_CHECK) == "strict" } {
    error $message
  }
  puts "WARNING: $message"
}

# rst_n carries the same budgets as the other inputs and is timed after
# placement, when the reset tree is buffered. Before that the synthesis
# report and the early layout stages turn recovery and removal checks off,
# so the reset reaches only data pins there.

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

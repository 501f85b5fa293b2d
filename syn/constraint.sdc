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
    {output 1085 axi_mshr_accept_tag {5}}
    {output 1095 axi_mshr_accept_tag {4}}
    {output 1110 axi_mshr_accept_tag {1 3}}
    {output 1120 axi_mshr_accept_tag {0 2}}
    {output 1045 axi_mshr_accept_valid {}}
    {output 830 axi_mshr_read_req_ready {}}
    {output 805 axi_mshr_read_rsp {350-449}}
    {output 810 axi_mshr_read_rsp {9-349}}
    {output 815 axi_mshr_read_rsp {1-8 450-519}}
    {output 840 axi_mshr_read_rsp {520}}
    {output 850 axi_mshr_read_rsp {0}}
    {output 1350 axi_mshr_read_rsp {525}}
    {output 1390 axi_mshr_read_rsp {523 526}}
    {output 1420 axi_mshr_read_rsp {522}}
    {output 1425 axi_mshr_read_rsp {524}}
    {output 1430 axi_mshr_read_rsp {521}}
    {output 1355 axi_mshr_read_rsp_valid {}}
    {output 900 axi_read_err_event {45-83}}
    {output 920 axi_read_err_event {86}}
    {output 930 axi_read_err_event {43-44 84}}
    {output 940 axi_read_err_event {8-9}}
    {output 945 axi_read_err_event {16-21}}
    {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
    {output 1025 axi_read_err_event {5}}
    {output 785 axi_wbb_write_req_ready {}}
    {output 1025 axi_wbb_write_rsp {0}}
    {output 1220 axi_wbb_write_rsp {2 4}}
    {output 1225 axi_wbb_write_rsp {3}}
    {output 1230 axi_wbb_write_rsp {5}}
    {output 1235 axi_wbb_write_rsp {6}}
    {output 1255 axi_wbb_write_rsp {1}}
    {output 1180 axi_wbb_write_rsp_valid {}}
    {output 900 axi_write_err_event {43-56 58-59 61-83}}
    {output 920 axi_write_err_event {85}}
    {output 930 axi_write_err_event {57 60 84}}
    {output 935 axi_write_err_event {8-9}}
    {output 945 axi_write_err_event {16-21}}
    {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
    {input 1165 mshr_axi_read_req {1-3 5 7-14 17-21 23-25 27-30 33-46}}
    {input 1170 mshr_axi_read_req {0 47}}
    {input 1175 mshr_axi_read_req {4 6 15-16 22 26 31-32}}
    {input 875 mshr_axi_read_req_valid {}}
    {input 1550 mshr_axi_read_rsp_ready {}}
    {input 760 wbb_axi_write_req {584 589 591-594 609 613 625}}
    {input 765 wbb_axi_write_req {585-588 590 595-608 610-612 614-624}}
    {input 800 wbb_axi_write_req {0-583}}
    {input 960 wbb_axi_write_req {626-630}}
    {input 965 wbb_axi_write_req {631}}
    {input 540 wbb_axi_write_req_valid {}}
  }
  sfl_data_array {
    {output 935 data_err_event {86}}
    {output 955 data_err_event {2 85 87}}
    {output 960 data_err_event {0-1 3-4 8 10 14-15 28-39 43-84}}
    {output 965 data_err_event {9 11-13}}
    {output 1020 data_err_event {5-7 16-27 40-42 88}}
    {output 1045 data_err_event {89}}
    {output 1015 data_ingress_wdb_free_p5 {0}}
    {output 1065 data_ingress_wdb_free_p5 {1}}
    {output 1080 data_ingress_wdb_free_p5 {2 4}}
    {output 1085 data_ingress_wdb_free_p5 {5}}
    {output 1090 data_ingress_wdb_free_p5 {3}}
    {output 1010 data_ingress_wdb_read_p4 {0-4}}
    {output 1540 data_ingress_wdb_read_p4 {5}}
    {output 1115 data_mshr_fill_ready {}}
    {output 1615 data_pipe_stall_req {}}
    {output 450 data_rsp_push_p5 {24 37-39 53-55}}
    {output 455 data_rsp_push_p5 {9-11}}
    {output 475 data_rsp_push_p5 {12-14 16-17 27-33 41-48 392 395 405 419-420 434 449-450}}
    {output 480 data_rsp_push_p5 {25 40 56 68-71 393 433 435-436}}
    {output 485 data_rsp_push_p5 {22-23 205-206 209-210 218-225 233-240 264-267 277 279-281 290-296 312 327 331 345 360 376 391 394 397-398 406-413 425 427 438 441 443-444 453-454}}
    {output 490 data_rsp_push_p5 {19-21 50-52 269-270 273-274 282-289 297-304 338 353 368 384 414 422 428 445}}
    {output 495 data_rsp_push_p5 {241 339-344 354-359 370-375}}
    {output 500 data_rsp_push_p5 {141-142 154-157 169-172 202-203 211-217 226-232 248 263 399 416 431 446-447 461-462 474-477 489-492}}
    {output 505 data_rsp_push_p5 {3 15 18 34-36 61-67 148 150 153 163 165 168 179 181 184 194 196 199 242-247 335-336 350-351 365-366 381-382 401 415 423 429 458-459 465-466 470-473 478-481 485-488 493-496}}
    {output 510 data_rsp_push_p5 {26 57-60 136-138 145-147 149 151-152 158-161 164 167 173-176 178 180 182-183 193 195 197-198 333-334 346-349 361-364 400 421 424 437 439-440 442 452 455}}
    {output 515 data_rsp_push_p5 {77-78 81-82 86 88 90-97 100-103 105-112 116-117 204 207-208 249-256 403-404 418 426 451 456 467 469 482 484 497-498 500}}
    {output 520 data_rsp_push_p5 {49 87 139 162 166 177 305 369 396}}
    {output 525 data_rsp_push_p5 {8 113 268 271-272 306-311 313-320 328-330 430}}
    {output 530 data_rsp_push_p5 {75 89 104 120 135 337 352 367 383 460 505-508 513 515-517}}
    {output 535 data_rsp_push_p5 {83-84 98-99 114-115 118-119 140 185-188 200-201 432 448 457 463-464 468 483 501-504 509-512}}
    {output 540 data_rsp_push_p5 {5 143-144 189-192 275-276 278 499}}
    {output 545 data_rsp_push_p5 {72-74 85 321-326 332 377-380 417 514 518-519}}
    {output 550 data_rsp_push_p5 {4 76 79-80 121-128 402}}
    {output 555 data_rsp_push_p5 {6 257-262}}
    {output 560 data_rsp_push_p5 {385 387-390}}
    {output 565 data_rsp_push_p5 {7 386}}
    {output 570 data_rsp_push_p5 {129-134}}
    {output 575 data_rsp_push_p5 {2}}
    {output 580 data_rsp_push_p5 {0}}
    {output 585 data_rsp_push_p5 {1}}
    {output 905 data_rsp_push_p5 {533}}
    {output 950 data_rsp_push_p5 {520-532}}
    {output 1040 data_rsp_push_valid_p5 {}}
    {output 355 data_wbb_data_p5 {73-75 88 101-103 117-119}}
    {output 370 data_wbb_data_p5 {76-78 80-81 91-97 105-112 456 459 469 483-484 498 513-514}}
    {output 375 data_wbb_data_p5 {86-87 89 104 120 132-135 269-270 273-274 282-289 297-304 328-331 341 343-345 354-360 376 391 457-458 461-462 470-477 489 491 497 499-500 502 505 507-508 517-518}}
    {output 380 data_wbb_data_p5 {83-85 114-116 305 333-334 337-338 346-353 361-368 395 402-409 417-424 432 434-440 448 455 478 486 492 509}}
    {output 385 data_wbb_data_p5 {205-206 218-221 233-236 266-267 275-281 290-296 312 327 463 480 495 525-526 538-541 553-556}}
    {output 390 data_wbb_data_p5 {3 79 82 90 98-100 121-131 200-202 209-217 222-225 227-229 231-232 237-240 242-248 257-263 306-311 399-400 414-415 429-430 445-446 465 479 487 493 510-511 522-523 529-530 534-537 542-545 549-552 557-560}}
    {output 395 data_wbb_data_p5 {4 141-142 145-146 150 152 154-161 164-167 169-176 180-181 268 271-272 313-320 397-398 410-413 425-428 464 467-468 482 485 488 490 501 503-504 506 515-516 519-520 531 533 546 548 561-562 564}}
    {output 400 data_wbb_data_p5 {113 151 203 226 230 241 332 335-336 369 377-384 392-394 433 460}}
    {output 405 data_wbb_data_p5 {72 139 153 168 177-179 182-184 199 370-375 401 416 431 494 524 569-572 577 579-581}}
    {output 410 data_wbb_data_p5 {147-148 162-163 204 207-208 249-256 264-265 339-340 342 447 496 512 521 527-528 532 547 563 565-568 573-576}}
    {output 415 data_wbb_data_p5 {5 136-138 149 385-390 396 441-444 481 578 582-583}}
    {output 420 data_wbb_data_p5 {6 140 143-144 185-192 321-326 466}}
    {output 425 data_wbb_data_p5 {2 449 451-454}}
    {output 430 data_wbb_data_p5 {7 450}}
    {output 435 data_wbb_data_p5 {0 193-198}}
    {output 445 data_wbb_data_p5 {1}}
    {output 615 data_wbb_data_p5 {8-71}}
    {output 950 data_wbb_data_p5 {584-588}}
    {output 1050 data_wbb_data_p5 {589}}
    {input 705 ingress_wdb_rdata {8 16 23-24 32 39-40 48 59 64 71}}
    {input 710 ingress_wdb_rdata {20-22 36-38 44-47 68-70}}
    {input 720 ingress_wdb_rdata {50-51 54-55 58 62-63}}
    {input 725 ingress_wdb_rdata {9 15 17 19 25 31 33 35 41 49 52-53 56-57 60-61 65 67}}
    {input 730 ingress_wdb_rdata {10-14 18 26-30 34 42-43 66}}
    {input 745 ingress_wdb_rdata {5-6}}
    {input 750 ingress_wdb_rdata {1 3}}
    {input 755 ingress_wdb_rdata {0 2 7 72-583}}
    {input 760 ingress_wdb_rdata {4}}
    {input 360 mshr_data_fill {520}}
    {input 370 mshr_data_fill {521-522}}
    {input 380 mshr_data_fill {523}}
    {input 425 mshr_data_fill {532}}
    {input 665 mshr_data_fill {87 97 126 161 368 374}}
    {input 670 mshr_data_fill {44 48 72 82-83 88 95 102 104 106 108-109 112 116 119 122-124 152 157 160 166 174 176 182 210 213 246 250 254-255 258 273 277 285 287 308 318 337 348 356 358 360 365 367 372 384 407 414 416-417 422 424 426-428 432 435-436 438 473 476 480-481}}
    {input 675 mshr_data_fill {18 29 33 42 45-47 54 64 74 80-81 84-85 96 98 110-111 114 118 133 136 139 144-146 149 156 158-159 162-164 167-168 170-172 175 178-180 183-184 186-188 190 192 195 197-199 208-209 212 214-215 219-221 225-231 234 236-238 242 244 251 256 259 261-265 279 291 293-294 296 298-299 301-302 306-307 310 323 327 330 336 340 344-345 352-353 357 359 362-363 370-371 375-379 383 389-391 402 404-405 408-409 412-413 419-421 423 429-430 434 437 440 442-444 448 451 455-456 458 460-462 464-466 474 479 483-484 486 491 494-496 500 503 510-513}}
    {input 680 mshr_data_fill {11 14 17 21 25 28 34 56 65 69 78 103 127 129-130 134 142 169 177 191 193-194 240 245 295 300 316 321 325 329 447 450 454 457 459 471 487 490 499 506-507 514}}
    {input 690 mshr_data_fill {86 125 128 153}}
    {input 695 mshr_data_fill {32 43 60 62 75 77 89 99-101 105 121 140 151 155 205-206 223-224 232 249 252 271-272 275 283 303 311-312 314-315 317 319 331 333 350 364 366 369 373 380 382 387 392 415 433 441 446 468 472 477 488 492}}
    {input 700 mshr_data_fill {9 16 19 23 27 30-31 35-38 40-41 50 52-53 58-59 63 66-67 70-71 91-94 107 115 131 135 143 147-148 150 165 173 181 189 196 200-201 204 207 211 216 235 239 243 247-248 253 260 267 270 274 276 278 280-281 284 286 288-290 292 297 304 313 320 322 328 338 341 343 347 349 354-355 361 386 388 393 397-398 406 411 418 425 431 439 453 463 467 469 475 478 482 485 493 498 501-502 504 509 517-519}}
    {input 705 mshr_data_fill {22 26 39 51 138 266 305 403}}
    {input 710 mshr_data_fill {120}}
    {input 715 mshr_data_fill {24 73 76 117 222 241 339 351 445}}
    {input 720 mshr_data_fill {10 13 15 20 55 68 79 217-218 233 268-269 309 326 342 346 381 394 400 410 449 452 470 489 508 516}}
    {input 725 mshr_data_fill {8 12 49 57 132 137 185 202 257}}
    {input 730 mshr_data_fill {1 3 5 385}}
    {input 735 mshr_data_fill {0 4}}
    {input 740 mshr_data_fill {282 334 395-396}}
    {input 745 mshr_data_fill {6 61 90 113 203 324 332 335 401 497 505}}
    {input 750 mshr_data_fill {141 154 515}}
    {input 755 mshr_data_fill {2 7}}
    {input 775 mshr_data_fill {399}}
    {input 875 mshr_data_fill {524-531}}
    {input 1030 pipe_data_cmd_p3 {26-30}}
    {input 1035 pipe_data_cmd_p3 {1-12}}
    {input 1065 pipe_data_cmd_p3 {86}}
    {input 1085 pipe_data_cmd_p3 {0 84}}
    {input 1090 pipe_data_cmd_p3 {79}}
    {input 1095 pipe_data_cmd_p3 {80-83 85}}
    {input 1130 pipe_data_cmd_p3 {24}}
    {input 1180 pipe_data_cmd_p3 {13}}
    {input 1210 pipe_data_cmd_p3 {15}}
    {input 1345 pipe_data_cmd_p3 {17}}
    {input 1350 pipe_data_cmd_p3 {18-20}}
    {input 1365 pipe_data_cmd_p3 {16}}
    {input 1515 pipe_data_cmd_p3 {32}}
    {input 1530 pipe_data_cmd_p3 {21}}
    {input 1540 pipe_data_cmd_p3 {77}}
    {input 1545 pipe_data_cmd_p3 {14 22-23 87}}
    {input 1550 pipe_data_cmd_p3 {78}}
    {input 1555 pipe_data_cmd_p3 {25 31}}
    {input 1570 pipe_data_cmd_p3 {75-76}}
    {input 1610 pipe_data_cmd_p3 {47-48}}
    {input 1615 pipe_data_cmd_p3 {41-45}}
    {input 1620 pipe_data_cmd_p3 {46}}
    {input 1625 pipe_data_cmd_p3 {39-40}}
    {input 1630 pipe_data_cmd_p3 {33-37}}
    {input 1635 pipe_data_cmd_p3 {38 49-74}}
    {input 970 pipe_stall {}}
  }
  sfl_err_rec {
    {input 935 err_events {269 629}}
    {input 955 err_events {365}}
    {input 960 err_events {0-15 28-31 40-42 101-105 130-132 177 185-187 196-207 220-222 268 270-301 313-357 360-364 366-367 370-375 382-402 445 447-457 460-465 472-492 536-624 626 630-637 641-645 658-672 715 717}}
    {input 965 err_events {359}}
    {input 975 err_events {719}}
    {input 990 err_events {89}}
    {input 1020 err_events {16-27 32-39 85 87 175 180-181 183-184 188-195 208-219 223-264 310 625 638-640 646-657 673-714}}
    {input 1025 err_events {43-84 182 265 267 302-309 311-312}}
    {input 1035 err_events {376-381 466-471}}
    {input 1040 err_events {86 368-369}}
    {input 1045 err_events {266 458-459 627-628}}
    {input 1050 err_events {403-404 444 507 510 534}}
    {input 1055 err_events {358 716}}
    {input 1060 err_events {446 535}}
    {input 1065 err_events {88 129}}
    {input 1075 err_events {718}}
    {input 1080 err_events {493-506 508-509 511-533}}
    {input 1085 err_events {127 405-443}}
    {input 1090 err_events {122}}
    {input 1095 err_events {125 128}}
    {input 1100 err_events {98-100 123-124 126}}
    {input 1110 err_events {96}}
    {input 1115 err_events {90 97 106-112 117 133-134 178}}
    {input 1120 err_events {176}}
    {input 1130 err_events {118-121}}
    {input 1135 err_events {135-144 147-149 152 158-159 162 166 168-170}}
    {input 1140 err_events {145-146 150 165 167 171-174}}
    {input 1150 err_events {151 153-157 160-161 163-164}}
    {input 1155 err_events {113-116}}
    {input 1170 err_events {91-95}}
    {input 1290 err_events {179}}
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
    {input 890 data_ingress_wdb_free_p5 {3}}
    {input 895 data_ingress_wdb_free_p5 {5}}
    {input 900 data_ingress_wdb_free_p5 {2}}
    {input 905 data_ingress_wdb_free_p5 {4}}
    {input 920 data_ingress_wdb_free_p5 {1}}
    {input 965 data_ingress_wdb_free_p5 {0}}
    {input 440 data_ingress_wdb_read_p4 {5}}
    {input 975 data_ingress_wdb_read_p4 {0-4}}
    {output 920 ingress_err_event {88}}
    {output 940 ingress_err_event {86}}
    {output 955 ingress_err_event {43-84}}
    {output 960 ingress_err_event {16-27 85}}
    {output 965 ingress_err_event {32-39 87}}
    {output 990 ingress_err_event {89}}
    {output 1020 ingress_err_event {0-15 28-31 40-42}}
    {output 315 ingress_maint_op_taken {}}
    {output 1075 ingress_mshr_wdb_grant {}}
    {output 720 ingress_pipe_op_p0 {64}}
    {output 740 ingress_pipe_op_p0 {60-63}}
    {output 745 ingress_pipe_op_p0 {59}}
    {output 750 ingress_pipe_op_p0 {65-68 72-77 82-93}}
    {output 760 ingress_pipe_op_p0 {69-71}}
    {output 835 ingress_pipe_op_p0 {141}}
    {output 860 ingress_pipe_op_p0 {140 142}}
    {output 875 ingress_pipe_op_p0 {143}}
    {output 885 ingress_pipe_op_p0 {54-55}}
    {output 895 ingress_pipe_op_p0 {144}}
    {output 910 ingress_pipe_op_p0 {3}}
    {output 915 ingress_pipe_op_p0 {28-51 53 139}}
    {output 920 ingress_pipe_op_p0 {52}}
    {output 930 ingress_pipe_op_p0 {0-2}}
    {output 990 ingress_pipe_op_p0 {78-81 110-111 118 125-126 135}}
    {output 995 ingress_pipe_op_p0 {112-117 119-124 127-134 136-137}}
    {output 1010 ingress_pipe_op_p0 {138}}
    {output 1040 ingress_pipe_op_p0 {101 109}}
    {output 1050 ingress_pipe_op_p0 {94-100 102-108}}
    {output 1190 ingress_pipe_op_p0 {11}}
    {output 1200 ingress_pipe_op_p0 {8-10}}
    {output 1220 ingress_pipe_op_p0 {4-7}}
    {output 1225 ingress_pipe_op_p0 {19}}
    {output 1230 ingress_pipe_op_p0 {27}}
    {output 1235 ingress_pipe_op_p0 {12-18}}
    {output 1240 ingress_pipe_op_p0 {20-26 57}}
    {output 1245 ingress_pipe_op_p0 {56}}
    {output 1285 ingress_pipe_op_p0 {58 145}}
    {output 1295 ingress_pipe_op_p0 {146}}
    {output 1620 ingress_pipe_stall_req {}}
    {output 905 ingress_req_err_event {88}}
    {output 925 ingress_req_err_event {86}}
    {output 960 ingress_req_err_event {8-10 16-27 43-84}}
    {output 1005 ingress_req_err_event {89}}
    {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
    {output 1225 ingress_wdb_rdata {0 2 4 72-583}}
    {output 1230 ingress_wdb_rdata {1 3 7}}
    {output 1235 ingress_wdb_rdata {5-6}}
    {output 1250 ingress_wdb_rdata {11-14 27-30 43}}
    {output 1255 ingress_wdb_rdata {9-10 15 17-19 25-26 31 33-35 41-42 52 56 60 65-67}}
    {output 1260 ingress_wdb_rdata {49-51 53-55 57-58 61-63}}
    {output 1270 ingress_wdb_rdata {20-21 36-37 44-47 68-69}}
    {output 1275 ingress_wdb_rdata {8 16 22-24 32 38-40 48 59 64 70-71}}
    {input 830 maint_ingress_init_done {}}
    {input 605 maint_ingress_op {58}}
    {input 665 maint_ingress_op {57}}
    {input 670 maint_ingress_op {18 22 25-26}}
    {input 680 maint_ingress_op {19 23 27}}
    {input 685 maint_ingress_op {14 17 20-21 24}}
    {input 690 maint_ingress_op {56}}
    {input 700 maint_ingress_op {6 10 12-13 15-16}}
    {input 705 maint_ingress_op {9}}
    {input 715 maint_ingress_op {5 7 11}}
    {input 720 maint_ingress_op {4 8}}
    {input 1090 maint_ingress_op {0-3}}
    {input 1120 maint_ingress_op {28-29 39}}
    {input 1125 maint_ingress_op {30-38 40-47}}
    {input 1135 maint_ingress_op {48-55}}
    {input 750 maint_ingress_op_valid {}}
    {input 880 mshr_ingress_wdb_free {5}}
    {input 900 mshr_ingress_wdb_free {3}}
    {input 910 mshr_ingress_wdb_free {2}}
    {input 915 mshr_ingress_wdb_free {1}}
    {input 920 mshr_ingress_wdb_free {4}}
    {input 975 mshr_ingress_wdb_free {0}}
    {input 610 mshr_ingress_wdb_read {5}}
    {input 1100 mshr_ingress_wdb_read {0 2-4}}
    {input 1105 mshr_ingress_wdb_read {1}}
    {input 920 pipe_ingress_hold {}}
    {input 1050 pipe_ingress_outcome_p3 {11-15}}
    {input 1120 pipe_ingress_outcome_p3 {0}}
    {input 1160 pipe_ingress_outcome_p3 {1}}
    {input 1170 pipe_ingress_outcome_p3 {2}}
    {input 1265 pipe_ingress_outcome_p3 {3}}
    {input 1290 pipe_ingress_outcome_p3 {5}}
    {input 1330 pipe_ingress_outcome_p3 {4}}
    {input 1345 pipe_ingress_outcome_p3 {16}}
    {input 1405 pipe_ingress_outcome_p3 {7}}
    {input 1420 pipe_ingress_outcome_p3 {8}}
    {input 1445 pipe_ingress_outcome_p3 {6}}
    {input 1450 pipe_ingress_outcome_p3 {10}}
    {input 1525 pipe_ingress_outcome_p3 {9}}
    {input 970 pipe_stall {}}
    {input 525 wake {19}}
    {input 530 wake {3-4 20 35-36 51-52 60}}
    {input 535 wake {12 28 31 39 44 47-48 55-56 63}}
    {input 540 wake {7-8 13 15-16 23-24 29 32 40 45 61 64}}
    {input 545 wake {5-6 21-22 37-38 53-54}}
    {input 550 wake {14 18 30 34 46 58 62}}
    {input 555 wake {9-11 17 25-27 33 41-43 49-50 57 59 65-66}}
    {input 640 wake {80 116}}
    {input 645 wake {84 120}}
    {input 650 wake {76 118}}
    {input 655 wake {78 100}}
    {input 660 wake {83 110 115}}
    {input 665 wake {88 99 104 108 121}}
    {input 670 wake {70 86-87 89 102-103 111-112 119}}
    {input 675 wake {68 72 77 92 109 117}}
    {input 680 wake {79 101 105 127-128}}
    {input 685 wake {85 93 95}}
    {input 690 wake {75 81 94 96-97 114 124 129}}
    {input 695 wake {67 73 91 107 113}}
    {input 700 wake {69 71 125}}
    {input 705 wake {126}}
    {input 710 wake {74 90 106 122}}
    {input 715 wake {123}}
    {input 730 wake {82 98 130}}
    {input 795 wake {0}}
    {input 815 wake {1}}
    {input 995 wake {2}}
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
    {input 1665 ingress_maint_op_taken {}}
    {output 1150 maint_ingress_init_done {}}
    {output 850 maint_ingress_op {48-55}}
    {output 860 maint_ingress_op {28-47}}
    {output 890 maint_ingress_op {3}}
    {output 895 maint_ingress_op {0-2}}
    {output 1260 maint_ingress_op {4 8}}
    {output 1265 maint_ingress_op {5 7 11}}
    {output 1275 maint_ingress_op {9}}
    {output 1280 maint_ingress_op {6 10 12-13 16}}
    {output 1285 maint_ingress_op {15}}
    {output 1290 maint_ingress_op {56}}
    {output 1295 maint_ingress_op {14 17 20 24}}
    {output 1300 maint_ingress_op {19 21 23 27}}
    {output 1310 maint_ingress_op {25}}
    {output 1315 maint_ingress_op {18 22 26}}
    {output 1320 maint_ingress_op {57}}
    {output 1375 maint_ingress_op {58}}
    {output 1230 maint_ingress_op_valid {}}
    {output 1015 maint_pred_flush {0-1}}
    {output 1045 maint_pred_flush {2}}
    {output 1230 maint_sampler_rotate {}}
    {output 980 maint_status {40}}
    {output 1000 maint_status {0}}
    {output 1020 maint_status {23 35}}
    {output 1030 maint_status {1 29 34}}
    {output 1035 maint_status {27 36}}
    {output 1040 maint_status {37-38}}
    {output 1045 maint_status {19 28}}
    {output 1050 maint_status {22}}
    {output 1055 maint_status {24}}
    {output 1060 maint_status {18 21 30}}
    {output 1070 maint_status {26 31}}
    {output 1075 maint_status {20 25 32}}
    {output 1080 maint_status {2 4-5 13}}
    {output 1085 maint_status {3 9 12 16-17}}
    {output 1090 maint_status {6-8 10-11 14-15}}
    {output 1120 maint_status {33}}
    {output 1595 maint_status {39}}
    {input 1195 pipe_maint_outcome_p3 {19}}
    {input 1380 pipe_maint_outcome_p3 {4 6}}
    {input 1385 pipe_maint_outcome_p3 {3}}
    {input 1395 pipe_maint_outcome_p3 {5}}
    {input 1405 pipe_maint_outcome_p3 {18}}
    {input 1410 pipe_maint_outcome_p3 {1}}
    {input 1425 pipe_maint_outcome_p3 {2}}
    {input 1455 pipe_maint_outcome_p3 {8-13}}
    {input 1460 pipe_maint_outcome_p3 {0}}
    {input 1465 pipe_maint_outcome_p3 {15}}
    {input 1520 pipe_maint_outcome_p3 {16}}
    {input 1530 pipe_maint_outcome_p3 {17}}
    {input 1545 pipe_maint_outcome_p3 {14}}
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
    {input 1015 wbb_tracker_busy {1-4 6-7 9-10 12-14 16-21 23 25-29 34-35 40 42 44 46-47 55 57 59}}
    {input 1020 wbb_tracker_busy {5 22 33 41 43 45 48-50 52-54 56 58 60}}
    {input 1025 wbb_tracker_busy {0 11 24 31 36-39 61-63}}
    {input 1030 wbb_tracker_busy {8 15 30 32 51}}
    {input 910 wbb_tracker_error {19 31 40 47}}
    {input 915 wbb_tracker_error {0 3 9 11-14 22-23 27-29 36-38 41 44-46 48 50 52 57 59-60 63}}
    {input 920 wbb_tracker_error {2 5 20 62}}
    {input 930 wbb_tracker_error {21 25 53}}
    {input 935 wbb_tracker_error {1 4 6-7 10 15 18 24 30 32-35 39 42-43 49 56 58 61}}
    {input 940 wbb_tracker_error {8 16-17 26 51 54-55}}
    {input 525 wbb_tracker_freed {16}}
    {input 530 wbb_tracker_freed {0-1 17 32-33 48-49 57}}
    {input 535 wbb_tracker_freed {9 25 28 36 41 44-45 52-53 60}}
    {input 540 wbb_tracker_freed {4-5 10 12-13 20-21 26 29 37 42 58 61}}
    {input 545 wbb_tracker_freed {2-3 18-19 34-35 50-51}}
    {input 550 wbb_tracker_freed {11 15 27 31 43 55 59}}
    {input 555 wbb_tracker_freed {6-8 14 22-24 30 38-40 46-47 54 56 62-63}}
  }
  sfl_mshr {
    {input 860 axi_mshr_accept_tag {0 2}}
    {input 870 axi_mshr_accept_tag {1 3}}
    {input 885 axi_mshr_accept_tag {4}}
    {input 895 axi_mshr_accept_tag {5}}
    {input 940 axi_mshr_accept_valid {}}
    {input 1150 axi_mshr_read_req_ready {}}
    {input 555 axi_mshr_read_rsp {521 524}}
    {input 560 axi_mshr_read_rsp {522}}
    {input 590 axi_mshr_read_rsp {523 526}}
    {input 630 axi_mshr_read_rsp {525}}
    {input 1135 axi_mshr_read_rsp {0}}
    {input 1140 axi_mshr_read_rsp {520}}
    {input 1165 axi_mshr_read_rsp {1-8 450-519}}
    {input 1170 axi_mshr_read_rsp {9-349}}
    {input 1175 axi_mshr_read_rsp {350-449}}
    {input 630 axi_mshr_read_rsp_valid {}}
    {input 870 data_mshr_fill_ready {}}
    {input 905 ingress_mshr_wdb_grant {}}
    {input 705 ingress_wdb_rdata {8 16 23-24 32 39-40 48 59 64 71}}
    {input 710 ingress_wdb_rdata {20-22 36-38 44-47 68-70}}
    {input 720 ingress_wdb_rdata {50-51 54-55 58 62-63}}
    {input 725 ingress_wdb_rdata {9 15 17 19 25 31 33 35 41 49 52-53 56-57 60-61 65 67}}
    {input 730 ingress_wdb_rdata {10-14 18 26-30 34 42-43 66}}
    {input 745 ingress_wdb_rdata {5-6}}
    {input 750 ingress_wdb_rdata {1 3}}
    {input 755 ingress_wdb_rdata {0 2 7 72-583}}
    {input 760 ingress_wdb_rdata {4}}
    {output 985 mshr_any_free {}}
    {output 810 mshr_axi_read_req {0 4 6 15-16 22 26 31-32}}
    {output 815 mshr_axi_read_req {1-3 5 7-14 17-21 23-25 27-30 33-41 46-47}}
    {output 820 mshr_axi_read_req {42-45}}
    {output 1105 mshr_axi_read_req_valid {}}
    {output 430 mshr_axi_read_rsp_ready {}}
    {output 1105 mshr_data_fill {524-531}}
    {output 1205 mshr_data_fill {399}}
    {output 1225 mshr_data_fill {2 7}}
    {output 1235 mshr_data_fill {6 90 113 141 154 203 324 332 335 401 497 515}}
    {output 1240 mshr_data_fill {61 282 334 395-396 505}}
    {output 1245 mshr_data_fill {4}}
    {output 1250 mshr_data_fill {0-1 3 5}}
    {output 1255 mshr_data_fill {8 12 137 202 257 385}}
    {output 1260 mshr_data_fill {10 13 15 20 49 57 68 132 185 218 233 268-269 309 326 342 346 394 400 410 449 452 470 489 508 516}}
    {output 1265 mshr_data_fill {24 55 73 76 79 117 217 222 241 339 351 381 445}}
    {output 1270 mshr_data_fill {120}}
    {output 1275 mshr_data_fill {22 26 138 266 403}}
    {output 1280 mshr_data_fill {9 16 19 23 27 30-31 35-40 50-53 58 63 66-67 70-71 92-93 107 115 131 143 147-148 150 165 173 181 189 196 200-201 204 207 211 216 253 260 267 274 276 278 280-281 284 286 288-289 292 297 304-305 313 320 322 343 347 354 361 386 388 397 406 431 439 453 463 467 469 475 482 485 493 498 501-502 504 509 517-519}}
    {output 1285 mshr_data_fill {32 41 43 59-60 62 75 77 89 91 94 99-101 105 121 135 140 151 155 205-206 223-224 232 235 239 243 247-249 252 270-272 275 283 290 303 311-312 314-315 319 328 333 338 341 349-350 355 366 369 380 382 387 392-393 398 411 415 418 425 433 441 446 468 472 477-478 488 492}}
    {output 1290 mshr_data_fill {86 125 128 153 317 331 364 373}}
    {output 1300 mshr_data_fill {11 14 17 21 25 34 69 78 103 130 134 142 193 240 245 295 316 329 499 514}}
    {output 1305 mshr_data_fill {18 28-29 33 45-46 54 56 64-65 80-81 84 96 118 127 129 133 136 139 144-146 149 158-159 162-164 167-172 175 177-180 183-184 186-188 190-191 194-195 197-199 212 214-215 219-221 226 231 234 237-238 242 244 256 259 261-263 265 279 291 293-294 296 298-302 307 310 321 325 330 336 340 344-345 352-353 363 370-371 375-379 383 389-391 408-409 412-413 419-421 423 434 447 450-451 454-462 464-466 471 474 483-484 486-487 490-491 494-496 500 503 506-507 510-513}}
    {output 1310 mshr_data_fill {42 44 47-48 72 74 82-83 85 88 95 98 102 104 106 108-112 114 116 119 122-124 152 156-157 160 166 174 176 182 192 208-210 213 225 227-230 236 246 250-251 254-255 258 264 273 277 285 287 306 308 318 323 327 337 348 356-360 362 365 367 372 384 402 404-405 407 414 416-417 422 424 426-430 432 435-438 440 442-444 448 473 476 479-481}}
    {output 1315 mshr_data_fill {87 97 126 161 368 374}}
    {output 1555 mshr_data_fill {532}}
    {output 1600 mshr_data_fill {523}}
    {output 1610 mshr_data_fill {521-522}}
    {output 1620 mshr_data_fill {520}}
    {output 1250 mshr_freed {15 31 63}}
    {output 1270 mshr_freed {23 39 55-56}}
    {output 1275 mshr_freed {7 59}}
    {output 1280 mshr_freed {2 4 58}}
    {output 1285 mshr_freed {6 24 40}}
    {output 1290 mshr_freed {0 8 14 27 29-30 46-47 57 62}}
    {output 1295 mshr_freed {18 26}}
    {output 1300 mshr_freed {12 28 38 60-61}}
    {output 1305 mshr_freed {25 34 50}}
    {output 1310 mshr_freed {1 3 5 10 19-20 22 35-36 42 44-45 52}}
    {output 1315 mshr_freed {21 32 37 41 54}}
    {output 1320 mshr_freed {16 43 48}}
    {output 1325 mshr_freed {11 33}}
    {output 1330 mshr_freed {51}}
    {output 1335 mshr_freed {9 17 53}}
    {output 1340 mshr_freed {13 49}}
    {output 1005 mshr_ingress_wdb_free {0}}
    {output 1060 mshr_ingress_wdb_free {4}}
    {output 1065 mshr_ingress_wdb_free {1}}
    {output 1075 mshr_ingress_wdb_free {2}}
    {output 1080 mshr_ingress_wdb_free {3}}
    {output 1100 mshr_ingress_wdb_free {5}}
    {output 875 mshr_ingress_wdb_read {1}}
    {output 880 mshr_ingress_wdb_read {0 2-4}}
    {output 1370 mshr_ingress_wdb_read {5}}
    {output 1540 mshr_pipe_free_count {0}}
    {output 1565 mshr_pipe_free_count {2-3}}
    {output 1575 mshr_pipe_free_count {1}}
    {output 1590 mshr_pipe_free_count {4-5}}
    {output 1600 mshr_pipe_free_count {6}}
    {output 1025 mshr_pipe_free_index {1}}
    {output 1120 mshr_pipe_free_index {2}}
    {output 1160 mshr_pipe_free_index {3}}
    {output 1170 mshr_pipe_free_index {0}}
    {output 1195 mshr_pipe_free_index {4}}
    {output 1215 mshr_pipe_free_index {5}}
    {output 1475 mshr_pipe_join_ok_p3 {}}
    {output 395 mshr_pipe_lookup_p1 {22}}
    {output 400 mshr_pipe_lookup_p1 {0 15}}
    {output 405 mshr_pipe_lookup_p1 {2 4-7 10 14}}
    {output 410 mshr_pipe_lookup_p1 {1 8-9 11 13}}
    {output 415 mshr_pipe_lookup_p1 {3 12}}
    {output 420 mshr_pipe_lookup_p1 {20}}
    {output 465 mshr_pipe_lookup_p1 {21}}
    {output 490 mshr_pipe_lookup_p1 {19}}
    {output 560 mshr_pipe_lookup_p1 {18}}
    {output 595 mshr_pipe_lookup_p1 {17}}
    {output 630 mshr_pipe_lookup_p1 {16}}
    {output 965 mshr_rsp_fill_push {0-532}}
    {output 1025 mshr_rsp_fill_push {533}}
    {output 1065 mshr_rsp_fill_push_valid {}}
    {input 710 pipe_mshr_check_p2 {45}}
    {input 755 pipe_mshr_check_p2 {44 47}}
    {input 775 pipe_mshr_check_p2 {43}}
    {input 815 pipe_mshr_check_p2 {48}}
    {input 845 pipe_mshr_check_p2 {46}}
    {input 875 pipe_mshr_check_p2 {23}}
    {input 910 pipe_mshr_check_p2 {7}}
    {input 925 pipe_mshr_check_p2 {5 14 25 35}}
    {input 930 pipe_mshr_check_p2 {1-3 15 28-30 34 39 42}}
    {input 935 pipe_mshr_check_p2 {6 21 24 32-33 38}}
    {input 945 pipe_mshr_check_p2 {8-9 11 13 22 31 36}}
    {input 955 pipe_mshr_check_p2 {19}}
    {input 960 pipe_mshr_check_p2 {12 16-18 20}}
    {input 965 pipe_mshr_check_p2 {10 26 41}}
    {input 970 pipe_mshr_check_p2 {4 37 40}}
    {input 975 pipe_mshr_check_p2 {0}}
    {input 985 pipe_mshr_check_p2 {27}}
    {input 1020 pipe_mshr_check_p2 {50}}
    {input 1300 pipe_mshr_check_p2 {49}}
    {input 910 pipe_mshr_cmd_p3 {17}}
    {input 955 pipe_mshr_cmd_p3 {48 72}}
    {input 960 pipe_mshr_cmd_p3 {39-44 49 51-55 58-59 61-63 65 69-71}}
    {input 965 pipe_mshr_cmd_p3 {31 35 45-47 50 56-57 60 64 66-68}}
    {input 970 pipe_mshr_cmd_p3 {32-34 36-38}}
    {input 990 pipe_mshr_cmd_p3 {30}}
    {input 1010 pipe_mshr_cmd_p3 {23 28}}
    {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
    {input 1030 pipe_mshr_cmd_p3 {0-4}}
    {input 1035 pipe_mshr_cmd_p3 {5-16}}
    {input 1250 pipe_mshr_cmd_p3 {73}}
    {input 1270 pipe_mshr_cmd_p3 {80}}
    {input 1275 pipe_mshr_cmd_p3 {74 78}}
    {input 1295 pipe_mshr_cmd_p3 {76 79}}
    {input 1300 pipe_mshr_cmd_p3 {18 75}}
    {input 1310 pipe_mshr_cmd_p3 {77}}
    {input 1315 pipe_mshr_cmd_p3 {21-22}}
    {input 1320 pipe_mshr_cmd_p3 {19}}
    {input 1325 pipe_mshr_cmd_p3 {20}}
    {input 400 pipe_mshr_lookup_p1 {5}}
    {input 410 pipe_mshr_lookup_p1 {0-1 3-4 6-7}}
    {input 415 pipe_mshr_lookup_p1 {2}}
    {input 425 pipe_mshr_lookup_p1 {50}}
    {input 440 pipe_mshr_lookup_p1 {51-53}}
    {input 455 pipe_mshr_lookup_p1 {54}}
    {input 480 pipe_mshr_lookup_p1 {9}}
    {input 490 pipe_mshr_lookup_p1 {8}}
    {input 500 pipe_mshr_lookup_p1 {22 47}}
    {input 505 pipe_mshr_lookup_p1 {13 24 27 48}}
    {input 510 pipe_mshr_lookup_p1 {18 35 43}}
    {input 515 pipe_mshr_lookup_p1 {11-12 15-17 19-21 25-26 29-31 39 42 44 46 49}}
    {input 520 pipe_mshr_lookup_p1 {23 33-34 36-37 41}}
    {input 525 pipe_mshr_lookup_p1 {14 28 32 38 45}}
    {input 530 pipe_mshr_lookup_p1 {10 40}}
    {input 700 pipe_mshr_lookup_p1 {55}}
    {input 1040 rsp_mshr_fill_freed {}}
  }
  sfl_partition_ctrl {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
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
    {input 1015 pipe_part_update_p3 {41-42 44-45}}
    {input 1020 pipe_part_update_p3 {43}}
    {input 1050 pipe_part_update_p3 {46}}
    {input 1070 pipe_part_update_p3 {51}}
    {input 1165 pipe_part_update_p3 {36}}
    {input 1220 pipe_part_update_p3 {16}}
    {input 1245 pipe_part_update_p3 {18 21 24}}
    {input 1255 pipe_part_update_p3 {26 31}}
    {input 1265 pipe_part_update_p3 {19 30}}
    {input 1275 pipe_part_update_p3 {25}}
    {input 1285 pipe_part_update_p3 {17 27}}
    {input 1290 pipe_part_update_p3 {23 28-29}}
    {input 1300 pipe_part_update_p3 {20 22}}
    {input 1310 pipe_part_update_p3 {15}}
    {input 1325 pipe_part_update_p3 {10}}
    {input 1340 pipe_part_update_p3 {3}}
    {input 1345 pipe_part_update_p3 {13}}
    {input 1350 pipe_part_update_p3 {4}}
    {input 1355 pipe_part_update_p3 {11}}
    {input 1360 pipe_part_update_p3 {2}}
    {input 1365 pipe_part_update_p3 {7 14}}
    {input 1370 pipe_part_update_p3 {12}}
    {input 1375 pipe_part_update_p3 {0 6 8}}
    {input 1385 pipe_part_update_p3 {1 5}}
    {input 1395 pipe_part_update_p3 {9}}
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
    {input 1325 pipe_pred_lookup_p1 {10}}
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
    {input 385 maint_status {39}}
    {input 865 maint_status {33}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17}}
    {input 900 maint_status {3-5 13}}
    {input 905 maint_status {2 20 32}}
    {input 910 maint_status {25-26}}
    {input 915 maint_status {31}}
    {input 920 maint_status {18 21}}
    {input 925 maint_status {24 30}}
    {input 930 maint_status {22}}
    {input 935 maint_status {19}}
    {input 940 maint_status {28 37}}
    {input 945 maint_status {27 38}}
    {input 950 maint_status {29 34 36}}
    {input 955 maint_status {1}}
    {input 960 maint_status {23 35}}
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
    {output 1475 regs_cfg {1}}
    {output 1480 regs_cfg {2}}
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
    {output 1510 regs_pipe_commit_req {}}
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
    {input 1080 pipe_sampler_access_p3 {8 52}}
    {input 1100 pipe_sampler_access_p3 {45 50}}
    {input 1110 pipe_sampler_access_p3 {46-49 51}}
    {input 1620 pipe_sampler_access_p3 {53}}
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
    {input 500 cfg {2}}
    {input 505 cfg {1}}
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
    {input 1030 data_rsp_push_p5 {520-532}}
    {input 1075 data_rsp_push_p5 {533}}
    {input 1400 data_rsp_push_p5 {0-1}}
    {input 1405 data_rsp_push_p5 {2}}
    {input 1410 data_rsp_push_p5 {129-134}}
    {input 1415 data_rsp_push_p5 {7 386}}
    {input 1420 data_rsp_push_p5 {385 387-390}}
    {input 1425 data_rsp_push_p5 {6 257-262}}
    {input 1430 data_rsp_push_p5 {76 121-124 402}}
    {input 1435 data_rsp_push_p5 {4 79-80 125-128 321-326 332 377-380 417}}
    {input 1440 data_rsp_push_p5 {5 72-74 85 143-144 189-192 275-276 278 499 514 518-519}}
    {input 1445 data_rsp_push_p5 {200-201 432 448 457 463-464 468 483 501-504 509-512}}
    {input 1450 data_rsp_push_p5 {83-84 98-99 114-115 118-119 140 185-188 337 352 367 383 460 505-508 513 515-517}}
    {input 1455 data_rsp_push_p5 {8 75 89 104 113 120 135 268 306-311 313-316 430}}
    {input 1460 data_rsp_push_p5 {49 87 139 162 166 177 271-272 305 317-320 328-330 369 396}}
    {input 1465 data_rsp_push_p5 {77-78 81-82 86 88 90-97 100-103 105-112 116-117 204 207-208 249-256 403-404 418 426 451 456 467 469 482 484 497-498 500}}
    {input 1470 data_rsp_push_p5 {136-138 147 149 151-152 164 167 178 180 182-183 193 195 197-198 333-334 346 348-349 361-364 400 421 424 437 439-440 442 452 455}}
    {input 1475 data_rsp_push_p5 {3 15 18 26 34-36 57-67 145-146 148 150 153 158-161 163 165 168 173-176 179 181 184 194 196 199 242-247 347 423 458-459 465-466 470-473 478-481 485-488 493-496}}
    {input 1480 data_rsp_push_p5 {141-142 154-157 169-172 202-203 211-217 226-232 248 263 335-336 350-351 365-366 381-382 399 401 415-416 429 431 446-447}}
    {input 1485 data_rsp_push_p5 {461-462 474-477 489-492}}
    {input 1490 data_rsp_push_p5 {19-21 50-52 241 269-270 273-274 282-289 297-304 339-344 354-359 370-375 414 445}}
    {input 1495 data_rsp_push_p5 {205-206 218-221 233-236 264-267 277 279-281 290-296 312 327 331 338 345 353 360 368 376 384 391 394 397-398 406-413 422 425 427-428 438 441 443-444 453-454}}
    {input 1500 data_rsp_push_p5 {22-23 25 40 56 68-71 209-210 222-225 237-240 393 433 435-436}}
    {input 1505 data_rsp_push_p5 {12-14 16-17 27-33 41-48 392 395 405 419-420 434 449-450}}
    {input 1530 data_rsp_push_p5 {9-11 24 37-39 53-55}}
    {input 945 data_rsp_push_valid_p5 {}}
    {input 955 mshr_rsp_fill_push {533}}
    {input 1015 mshr_rsp_fill_push {0-532}}
    {input 915 mshr_rsp_fill_push_valid {}}
    {input 1470 pipe_rsp_opcode_p0 {1}}
    {input 1475 pipe_rsp_opcode_p0 {0 2}}
    {input 1470 pipe_rsp_partition_p0 {0-3}}
    {input 1570 pipe_rsp_slot_release_p3 {}}
    {input 1315 pipe_rsp_slot_reserve_p0 {}}
    {input 970 pipe_stall {}}
    {output 940 rsp_err_event {87-88}}
    {output 960 rsp_err_event {85}}
    {output 1020 rsp_err_event {0-84 86}}
    {output 1045 rsp_err_event {89}}
    {output 1185 rsp_hit_slot_freed {}}
    {output 940 rsp_mshr_fill_freed {}}
    {output 1015 rsp_pipe_partition_p1 {3}}
    {output 1035 rsp_pipe_partition_p1 {2}}
    {output 1065 rsp_pipe_partition_p1 {1}}
    {output 1100 rsp_pipe_partition_p1 {0}}
    {output 1305 rsp_pipe_slot_available {}}
  }
  sfl_tag_pipe {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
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
    {input 370 data_pipe_stall_req {}}
    {input 685 ingress_pipe_op_p0 {146}}
    {input 695 ingress_pipe_op_p0 {58 145}}
    {input 735 ingress_pipe_op_p0 {56}}
    {input 740 ingress_pipe_op_p0 {57}}
    {input 745 ingress_pipe_op_p0 {12-18 20-26}}
    {input 750 ingress_pipe_op_p0 {27}}
    {input 755 ingress_pipe_op_p0 {19}}
    {input 760 ingress_pipe_op_p0 {4-7}}
    {input 780 ingress_pipe_op_p0 {8-10}}
    {input 790 ingress_pipe_op_p0 {11}}
    {input 930 ingress_pipe_op_p0 {94-100 102-108}}
    {input 940 ingress_pipe_op_p0 {101 109}}
    {input 970 ingress_pipe_op_p0 {138}}
    {input 985 ingress_pipe_op_p0 {112-117 119-124 127-134 136-137}}
    {input 990 ingress_pipe_op_p0 {78-81 110-111 118 125-126 135}}
    {input 1050 ingress_pipe_op_p0 {0-2}}
    {input 1065 ingress_pipe_op_p0 {28-53 139}}
    {input 1070 ingress_pipe_op_p0 {3}}
    {input 1090 ingress_pipe_op_p0 {144}}
    {input 1095 ingress_pipe_op_p0 {54-55}}
    {input 1110 ingress_pipe_op_p0 {143}}
    {input 1120 ingress_pipe_op_p0 {140 142}}
    {input 1145 ingress_pipe_op_p0 {141}}
    {input 1220 ingress_pipe_op_p0 {69-71}}
    {input 1230 ingress_pipe_op_p0 {65-68 72-77 82-93}}
    {input 1235 ingress_pipe_op_p0 {59}}
    {input 1240 ingress_pipe_op_p0 {60-63}}
    {input 1265 ingress_pipe_op_p0 {64}}
    {input 360 ingress_pipe_stall_req {}}
    {input 385 maint_status {39}}
    {input 865 maint_status {33}}
    {input 890 maint_status {6-8 14-15}}
    {input 895 maint_status {9-12 16-17}}
    {input 900 maint_status {3-5 13}}
    {input 905 maint_status {2 20 32}}
    {input 910 maint_status {25-26}}
    {input 915 maint_status {31}}
    {input 920 maint_status {18 21}}
    {input 925 maint_status {24 30}}
    {input 930 maint_status {22}}
    {input 935 maint_status {19}}
    {input 940 maint_status {28 37}}
    {input 945 maint_status {27 38}}
    {input 950 maint_status {29 34 36}}
    {input 955 maint_status {1}}
    {input 960 maint_status {23 35}}
    {input 985 maint_status {0}}
    {input 1000 maint_status {40}}
    {input 380 mshr_pipe_free_count {6}}
    {input 390 mshr_pipe_free_count {5}}
    {input 395 mshr_pipe_free_count {4}}
    {input 405 mshr_pipe_free_count {1}}
    {input 415 mshr_pipe_free_count {2-3}}
    {input 440 mshr_pipe_free_count {0}}
    {input 770 mshr_pipe_free_index {5}}
    {input 785 mshr_pipe_free_index {4}}
    {input 815 mshr_pipe_free_index {0}}
    {input 820 mshr_pipe_free_index {3}}
    {input 865 mshr_pipe_free_index {2}}
    {input 955 mshr_pipe_free_index {1}}
    {input 505 mshr_pipe_join_ok_p3 {}}
    {input 1350 mshr_pipe_lookup_p1 {16}}
    {input 1385 mshr_pipe_lookup_p1 {17}}
    {input 1425 mshr_pipe_lookup_p1 {18}}
    {input 1490 mshr_pipe_lookup_p1 {19}}
    {input 1515 mshr_pipe_lookup_p1 {21}}
    {input 1560 mshr_pipe_lookup_p1 {20}}
    {input 1565 mshr_pipe_lookup_p1 {3 12}}
    {input 1570 mshr_pipe_lookup_p1 {1 8-9 13}}
    {input 1575 mshr_pipe_lookup_p1 {2 5-6 10-11 14}}
    {input 1580 mshr_pipe_lookup_p1 {0 4 7 15}}
    {input 1585 mshr_pipe_lookup_p1 {22}}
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
    {output 345 pipe_data_cmd_p3 {38 49-74}}
    {output 350 pipe_data_cmd_p3 {33-37}}
    {output 355 pipe_data_cmd_p3 {39-40}}
    {output 365 pipe_data_cmd_p3 {42-44 46}}
    {output 370 pipe_data_cmd_p3 {41 45 47-48}}
    {output 410 pipe_data_cmd_p3 {76}}
    {output 415 pipe_data_cmd_p3 {75}}
    {output 430 pipe_data_cmd_p3 {25 31}}
    {output 435 pipe_data_cmd_p3 {22 78 87}}
    {output 440 pipe_data_cmd_p3 {14 23 77}}
    {output 450 pipe_data_cmd_p3 {21}}
    {output 465 pipe_data_cmd_p3 {32}}
    {output 615 pipe_data_cmd_p3 {16}}
    {output 630 pipe_data_cmd_p3 {18-20}}
    {output 635 pipe_data_cmd_p3 {17}}
    {output 775 pipe_data_cmd_p3 {15}}
    {output 805 pipe_data_cmd_p3 {13}}
    {output 850 pipe_data_cmd_p3 {24}}
    {output 885 pipe_data_cmd_p3 {80-83 85}}
    {output 890 pipe_data_cmd_p3 {79}}
    {output 895 pipe_data_cmd_p3 {0 84}}
    {output 915 pipe_data_cmd_p3 {86}}
    {output 945 pipe_data_cmd_p3 {1-12}}
    {output 950 pipe_data_cmd_p3 {26-30}}
    {output 690 pipe_err_event {89}}
    {output 810 pipe_err_event {1-5}}
    {output 825 pipe_err_event {23-26}}
    {output 830 pipe_err_event {61 63-67 70-71 73-74}}
    {output 840 pipe_err_event {55-56 60 75 77 81-84}}
    {output 845 pipe_err_event {45-54 57-59 62 68-69 72 76 78-80}}
    {output 850 pipe_err_event {28-31}}
    {output 860 pipe_err_event {86}}
    {output 865 pipe_err_event {0 7 16-22 27 88}}
    {output 870 pipe_err_event {43-44}}
    {output 875 pipe_err_event {6}}
    {output 880 pipe_err_event {8-10}}
    {output 885 pipe_err_event {33-36 38}}
    {output 890 pipe_err_event {32}}
    {output 895 pipe_err_event {37}}
    {output 915 pipe_err_event {39}}
    {output 960 pipe_err_event {85}}
    {output 1020 pipe_err_event {11-15 40-42 87}}
    {output 1065 pipe_ingress_hold {}}
    {output 455 pipe_ingress_outcome_p3 {9}}
    {output 530 pipe_ingress_outcome_p3 {10}}
    {output 540 pipe_ingress_outcome_p3 {6}}
    {output 560 pipe_ingress_outcome_p3 {8}}
    {output 575 pipe_ingress_outcome_p3 {7}}
    {output 635 pipe_ingress_outcome_p3 {16}}
    {output 655 pipe_ingress_outcome_p3 {4}}
    {output 690 pipe_ingress_outcome_p3 {5}}
    {output 720 pipe_ingress_outcome_p3 {3}}
    {output 810 pipe_ingress_outcome_p3 {2}}
    {output 825 pipe_ingress_outcome_p3 {1}}
    {output 860 pipe_ingress_outcome_p3 {0}}
    {output 930 pipe_ingress_outcome_p3 {11-15}}
    {output 395 pipe_maint_outcome_p3 {7}}
    {output 435 pipe_maint_outcome_p3 {14}}
    {output 450 pipe_maint_outcome_p3 {17}}
    {output 460 pipe_maint_outcome_p3 {16}}
    {output 515 pipe_maint_outcome_p3 {15}}
    {output 520 pipe_maint_outcome_p3 {0}}
    {output 525 pipe_maint_outcome_p3 {8-13}}
    {output 555 pipe_maint_outcome_p3 {2}}
    {output 570 pipe_maint_outcome_p3 {1}}
    {output 575 pipe_maint_outcome_p3 {18}}
    {output 590 pipe_maint_outcome_p3 {5}}
    {output 595 pipe_maint_outcome_p3 {3}}
    {output 600 pipe_maint_outcome_p3 {4 6}}
    {output 785 pipe_maint_outcome_p3 {19}}
    {output 685 pipe_mshr_check_p2 {49}}
    {output 965 pipe_mshr_check_p2 {50}}
    {output 995 pipe_mshr_check_p2 {27}}
    {output 1005 pipe_mshr_check_p2 {0}}
    {output 1010 pipe_mshr_check_p2 {4 37 40}}
    {output 1015 pipe_mshr_check_p2 {26 41}}
    {output 1020 pipe_mshr_check_p2 {10 12 16-17 20}}
    {output 1025 pipe_mshr_check_p2 {18-19}}
    {output 1035 pipe_mshr_check_p2 {8 11 22 31 36}}
    {output 1040 pipe_mshr_check_p2 {9 13}}
    {output 1045 pipe_mshr_check_p2 {6 24 32-33}}
    {output 1050 pipe_mshr_check_p2 {1-3 15 21 28-30 34 38-39 42}}
    {output 1055 pipe_mshr_check_p2 {5 14 35}}
    {output 1060 pipe_mshr_check_p2 {25}}
    {output 1070 pipe_mshr_check_p2 {7}}
    {output 1105 pipe_mshr_check_p2 {23}}
    {output 1135 pipe_mshr_check_p2 {46}}
    {output 1165 pipe_mshr_check_p2 {48}}
    {output 1205 pipe_mshr_check_p2 {43}}
    {output 1225 pipe_mshr_check_p2 {44 47}}
    {output 1275 pipe_mshr_check_p2 {45}}
    {output 655 pipe_mshr_cmd_p3 {20}}
    {output 660 pipe_mshr_cmd_p3 {19}}
    {output 665 pipe_mshr_cmd_p3 {21-22}}
    {output 670 pipe_mshr_cmd_p3 {77}}
    {output 685 pipe_mshr_cmd_p3 {18 75-76 79}}
    {output 705 pipe_mshr_cmd_p3 {78}}
    {output 710 pipe_mshr_cmd_p3 {74 80}}
    {output 735 pipe_mshr_cmd_p3 {73}}
    {output 945 pipe_mshr_cmd_p3 {5-16}}
    {output 950 pipe_mshr_cmd_p3 {0-4}}
    {output 960 pipe_mshr_cmd_p3 {24-27 29}}
    {output 970 pipe_mshr_cmd_p3 {23 28}}
    {output 995 pipe_mshr_cmd_p3 {30}}
    {output 1015 pipe_mshr_cmd_p3 {31-38 46 50 64 66-68}}
    {output 1020 pipe_mshr_cmd_p3 {39-40 42-45 47 49 51-63 65 69-71}}
    {output 1025 pipe_mshr_cmd_p3 {41 48 72}}
    {output 1070 pipe_mshr_cmd_p3 {17}}
    {output 1280 pipe_mshr_lookup_p1 {55}}
    {output 1450 pipe_mshr_lookup_p1 {10 40}}
    {output 1455 pipe_mshr_lookup_p1 {14 28 32 45}}
    {output 1460 pipe_mshr_lookup_p1 {23 33-34 36-38 41}}
    {output 1465 pipe_mshr_lookup_p1 {11-12 15-17 19-21 25-26 29-30 39 44 46 49}}
    {output 1470 pipe_mshr_lookup_p1 {18 31 42-43}}
    {output 1475 pipe_mshr_lookup_p1 {24 27 35}}
    {output 1480 pipe_mshr_lookup_p1 {13 22 47-48}}
    {output 1490 pipe_mshr_lookup_p1 {8}}
    {output 1500 pipe_mshr_lookup_p1 {9}}
    {output 1525 pipe_mshr_lookup_p1 {54}}
    {output 1540 pipe_mshr_lookup_p1 {51-53}}
    {output 1560 pipe_mshr_lookup_p1 {50}}
    {output 1565 pipe_mshr_lookup_p1 {2}}
    {output 1570 pipe_mshr_lookup_p1 {0-1 3-4 6-7}}
    {output 1580 pipe_mshr_lookup_p1 {5}}
    {output 585 pipe_part_update_p3 {9}}
    {output 595 pipe_part_update_p3 {1 5}}
    {output 605 pipe_part_update_p3 {0 6 8}}
    {output 610 pipe_part_update_p3 {12}}
    {output 615 pipe_part_update_p3 {7 14}}
    {output 620 pipe_part_update_p3 {2}}
    {output 630 pipe_part_update_p3 {4 11}}
    {output 635 pipe_part_update_p3 {13}}
    {output 640 pipe_part_update_p3 {3}}
    {output 660 pipe_part_update_p3 {10}}
    {output 670 pipe_part_update_p3 {15}}
    {output 680 pipe_part_update_p3 {22}}
    {output 685 pipe_part_update_p3 {20}}
    {output 690 pipe_part_update_p3 {23 28}}
    {output 695 pipe_part_update_p3 {17 29}}
    {output 700 pipe_part_update_p3 {27}}
    {output 705 pipe_part_update_p3 {25}}
    {output 715 pipe_part_update_p3 {30}}
    {output 720 pipe_part_update_p3 {19}}
    {output 725 pipe_part_update_p3 {26 31}}
    {output 735 pipe_part_update_p3 {18 21}}
    {output 740 pipe_part_update_p3 {24}}
    {output 760 pipe_part_update_p3 {16}}
    {output 820 pipe_part_update_p3 {36}}
    {output 910 pipe_part_update_p3 {51}}
    {output 930 pipe_part_update_p3 {46}}
    {output 965 pipe_part_update_p3 {41-43 45}}
    {output 970 pipe_part_update_p3 {44}}
    {output 995 pipe_part_update_p3 {32 35}}
    {output 1005 pipe_part_update_p3 {33-34}}
    {output 1300 pipe_part_update_p3 {47 49-50}}
    {output 1305 pipe_part_update_p3 {48}}
    {output 1310 pipe_part_update_p3 {37-40}}
    {output 480 pipe_pred_lookup_p1 {9}}
    {output 520 pipe_pred_lookup_p1 {8}}
    {output 655 pipe_pred_lookup_p1 {10}}
    {output 985 pipe_pred_lookup_p1 {7}}
    {output 1020 pipe_pred_lookup_p1 {0-3}}
    {output 1030 pipe_pred_lookup_p1 {4-6}}
    {output 815 pipe_regs_commit_ack {}}
    {output 505 pipe_rsp_opcode_p0 {2}}
    {output 510 pipe_rsp_opcode_p0 {0-1}}
    {output 510 pipe_rsp_partition_p0 {0-3}}
    {output 410 pipe_rsp_slot_release_p3 {}}
    {output 670 pipe_rsp_slot_reserve_p0 {}}
    {output 360 pipe_sampler_access_p3 {53}}
    {output 870 pipe_sampler_access_p3 {46-49 51}}
    {output 880 pipe_sampler_access_p3 {45 50}}
    {output 905 pipe_sampler_access_p3 {8 52}}
    {output 920 pipe_sampler_access_p3 {35-44}}
    {output 930 pipe_sampler_access_p3 {0-3 7}}
    {output 940 pipe_sampler_access_p3 {4-6 9-34}}
    {output 1010 pipe_stall {}}
    {output 615 pipe_victim_req_p2 {195}}
    {output 655 pipe_victim_req_p2 {196}}
    {output 925 pipe_victim_req_p2 {197}}
    {output 945 pipe_victim_req_p2 {202}}
    {output 1010 pipe_victim_req_p2 {176}}
    {output 1040 pipe_victim_req_p2 {184}}
    {output 1050 pipe_victim_req_p2 {181}}
    {output 1055 pipe_victim_req_p2 {188-189 191}}
    {output 1060 pipe_victim_req_p2 {6 8}}
    {output 1070 pipe_victim_req_p2 {5 187}}
    {output 1075 pipe_victim_req_p2 {13-14 179 182 190}}
    {output 1080 pipe_victim_req_p2 {1-2 11 180}}
    {output 1085 pipe_victim_req_p2 {3 10 12 15 186}}
    {output 1090 pipe_victim_req_p2 {0 4 40}}
    {output 1095 pipe_victim_req_p2 {9 29 59 77 185}}
    {output 1100 pipe_victim_req_p2 {7 64 178 183}}
    {output 1105 pipe_victim_req_p2 {34 58 65 70 76}}
    {output 1110 pipe_victim_req_p2 {22 41 46 82}}
    {output 1115 pipe_victim_req_p2 {35 52 88-89 94}}
    {output 1120 pipe_victim_req_p2 {32 47 53 71 83 101}}
    {output 1125 pipe_victim_req_p2 {28 44 95 98}}
    {output 1130 pipe_victim_req_p2 {16 23 62 80}}
    {output 1135 pipe_victim_req_p2 {106}}
    {output 1140 pipe_victim_req_p2 {17 26 38 50 68 104 107 177}}
    {output 1145 pipe_victim_req_p2 {110}}
    {output 1150 pipe_victim_req_p2 {31 56 74 79 86 100}}
    {output 1155 pipe_victim_req_p2 {30 33 42 61 97}}
    {output 1160 pipe_victim_req_p2 {20 39 43 45 48 51 60 63 78 81 92}}
    {output 1165 pipe_victim_req_p2 {36-37 49 66-67 69 108-109 111}}
    {output 1170 pipe_victim_req_p2 {55 96 99 102-103 105}}
    {output 1175 pipe_victim_req_p2 {18-19 21 24-25 27 72 75}}
    {output 1180 pipe_victim_req_p2 {54 57 73 85 90-91 93}}
    {output 1185 pipe_victim_req_p2 {84 87}}
    {output 1190 pipe_victim_req_p2 {154}}
    {output 1195 pipe_victim_req_p2 {194}}
    {output 1205 pipe_victim_req_p2 {134 146}}
    {output 1210 pipe_victim_req_p2 {114 162}}
    {output 1215 pipe_victim_req_p2 {161}}
    {output 1220 pipe_victim_req_p2 {170}}
    {output 1225 pipe_victim_req_p2 {121 126 133 135 145 147 153 174}}
    {output 1230 pipe_victim_req_p2 {163 169}}
    {output 1235 pipe_victim_req_p2 {122 137 150 165 171}}
    {output 1240 pipe_victim_req_p2 {118 132 144 175}}
    {output 1245 pipe_victim_req_p2 {123 125 127 138-139 155 164 173 199}}
    {output 1250 pipe_victim_req_p2 {113 141 143 149 152 166-168 192}}
    {output 1255 pipe_victim_req_p2 {142 151 160 172 193}}
    {output 1260 pipe_victim_req_p2 {115-116 124}}
    {output 1265 pipe_victim_req_p2 {112 117 119 129 131 136}}
    {output 1270 pipe_victim_req_p2 {120 157 159}}
    {output 1280 pipe_victim_req_p2 {148 158}}
    {output 1285 pipe_victim_req_p2 {140 156 200}}
    {output 1290 pipe_victim_req_p2 {128 130}}
    {output 1295 pipe_victim_req_p2 {198 201}}
    {output 535 pipe_wbb_alloc_p3 {11-12 14-41}}
    {output 540 pipe_wbb_alloc_p3 {0 5}}
    {output 550 pipe_wbb_alloc_p3 {1-2 8-10 13}}
    {output 560 pipe_wbb_alloc_p3 {4}}
    {output 570 pipe_wbb_alloc_p3 {3 6-7}}
    {output 700 pipe_wbb_alloc_p3 {54}}
    {output 800 pipe_wbb_alloc_p3 {53}}
    {output 805 pipe_wbb_alloc_p3 {43 48}}
    {output 810 pipe_wbb_alloc_p3 {50}}
    {output 815 pipe_wbb_alloc_p3 {51}}
    {output 820 pipe_wbb_alloc_p3 {52}}
    {output 825 pipe_wbb_alloc_p3 {42}}
    {output 830 pipe_wbb_alloc_p3 {49}}
    {output 850 pipe_wbb_alloc_p3 {46}}
    {output 855 pipe_wbb_alloc_p3 {44}}
    {output 870 pipe_wbb_alloc_p3 {45 47}}
    {output 385 pipe_wbb_lookup_p0 {0-6}}
    {output 410 pipe_wbb_lookup_p0 {7}}
    {output 495 pipe_wbb_lookup_p0 {50}}
    {output 505 pipe_wbb_lookup_p0 {10 16-25 32 39-40 49}}
    {output 510 pipe_wbb_lookup_p0 {8-9 11-15 26-31 33-38 41-48}}
    {input 1090 pred_pipe_row_p2 {12-13}}
    {input 1490 pred_pipe_row_p2 {10-11}}
    {input 1495 pred_pipe_row_p2 {3-6}}
    {input 1555 pred_pipe_row_p2 {8-9}}
    {input 1560 pred_pipe_row_p2 {7}}
    {input 1565 pred_pipe_row_p2 {1-2}}
    {input 1570 pred_pipe_row_p2 {0}}
    {input 520 pred_srrip_force {}}
    {input 470 regs_pipe_commit_req {}}
    {input 880 rsp_pipe_partition_p1 {0}}
    {input 915 rsp_pipe_partition_p1 {1}}
    {input 945 rsp_pipe_partition_p1 {2}}
    {input 965 rsp_pipe_partition_p1 {3}}
    {input 675 rsp_pipe_slot_available {}}
    {input 385 victim_pipe_result_p3 {2}}
    {input 400 victim_pipe_result_p3 {24}}
    {input 445 victim_pipe_result_p3 {12}}
    {input 450 victim_pipe_result_p3 {15}}
    {input 460 victim_pipe_result_p3 {16-17}}
    {input 465 victim_pipe_result_p3 {19}}
    {input 475 victim_pipe_result_p3 {18}}
    {input 485 victim_pipe_result_p3 {5 14}}
    {input 490 victim_pipe_result_p3 {6 13}}
    {input 500 victim_pipe_result_p3 {11}}
    {input 505 victim_pipe_result_p3 {9-10}}
    {input 510 victim_pipe_result_p3 {4}}
    {input 515 victim_pipe_result_p3 {7-8}}
    {input 760 victim_pipe_result_p3 {20}}
    {input 770 victim_pipe_result_p3 {22}}
    {input 785 victim_pipe_result_p3 {21 23}}
    {input 970 victim_pipe_result_p3 {1}}
    {input 990 victim_pipe_result_p3 {0}}
    {input 1060 victim_pipe_result_p3 {3}}
    {input 525 wake {19}}
    {input 530 wake {3-4 20 35-36 51-52 60}}
    {input 535 wake {12 28 31 39 44 47-48 55-56 63}}
    {input 540 wake {7-8 13 15-16 23-24 29 32 40 45 61 64}}
    {input 545 wake {5-6 21-22 37-38 53-54}}
    {input 550 wake {14 18 30 34 46 58 62}}
    {input 555 wake {9-11 17 25-27 33 41-43 49-50 57 59 65-66}}
    {input 640 wake {80 116}}
    {input 645 wake {84 120}}
    {input 650 wake {76 118}}
    {input 655 wake {78 100}}
    {input 660 wake {83 110 115}}
    {input 665 wake {88 99 104 108 121}}
    {input 670 wake {70 86-87 89 102-103 111-112 119}}
    {input 675 wake {68 72 77 92 109 117}}
    {input 680 wake {79 101 105 127-128}}
    {input 685 wake {85 93 95}}
    {input 690 wake {75 81 94 96-97 114 124 129}}
    {input 695 wake {67 73 91 107 113}}
    {input 700 wake {69 71 125}}
    {input 705 wake {126}}
    {input 710 wake {74 90 106 122}}
    {input 715 wake {123}}
    {input 730 wake {82 98 130}}
    {input 795 wake {0}}
    {input 815 wake {1}}
    {input 995 wake {2}}
    {input 375 wbb_pipe_free {12 23}}
    {input 380 wbb_pipe_free {13 17}}
    {input 390 wbb_pipe_free {11 14-16}}
    {input 395 wbb_pipe_free {18-22}}
    {input 610 wbb_pipe_free {3 5}}
    {input 620 wbb_pipe_free {2}}
    {input 635 wbb_pipe_free {4 7}}
    {input 645 wbb_pipe_free {9-10}}
    {input 650 wbb_pipe_free {8}}
    {input 675 wbb_pipe_free {0 6}}
    {input 705 wbb_pipe_free {1}}
    {input 1135 wbb_pipe_lookup_p1 {0}}
    {input 1160 wbb_pipe_lookup_p1 {1}}
    {input 1180 wbb_pipe_lookup_p1 {2}}
    {input 1235 wbb_pipe_lookup_p1 {3}}
    {input 1265 wbb_pipe_lookup_p1 {5}}
    {input 1280 wbb_pipe_lookup_p1 {4}}
    {input 1325 wbb_pipe_lookup_p1 {6}}
  }
  sfl_victim_sel {
    {input 405 cfg {3}}
    {input 440 cfg {4}}
    {input 460 cfg {5}}
    {input 475 cfg {6}}
    {input 485 cfg {7}}
    {input 500 cfg {2}}
    {input 505 cfg {1}}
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
    {input 1015 pipe_part_update_p3 {41-42 44-45}}
    {input 1020 pipe_part_update_p3 {43}}
    {input 1050 pipe_part_update_p3 {46}}
    {input 1070 pipe_part_update_p3 {51}}
    {input 1165 pipe_part_update_p3 {36}}
    {input 1220 pipe_part_update_p3 {16}}
    {input 1245 pipe_part_update_p3 {18 21 24}}
    {input 1255 pipe_part_update_p3 {26 31}}
    {input 1265 pipe_part_update_p3 {19 30}}
    {input 1275 pipe_part_update_p3 {25}}
    {input 1285 pipe_part_update_p3 {17 27}}
    {input 1290 pipe_part_update_p3 {23 28-29}}
    {input 1300 pipe_part_update_p3 {20 22}}
    {input 1310 pipe_part_update_p3 {15}}
    {input 1325 pipe_part_update_p3 {10}}
    {input 1340 pipe_part_update_p3 {3}}
    {input 1345 pipe_part_update_p3 {13}}
    {input 1350 pipe_part_update_p3 {4}}
    {input 1355 pipe_part_update_p3 {11}}
    {input 1360 pipe_part_update_p3 {2}}
    {input 1365 pipe_part_update_p3 {7 14}}
    {input 1370 pipe_part_update_p3 {12}}
    {input 1375 pipe_part_update_p3 {0 6 8}}
    {input 1385 pipe_part_update_p3 {1 5}}
    {input 1395 pipe_part_update_p3 {9}}
    {input 970 pipe_stall {}}
    {input 685 pipe_victim_req_p2 {198 201}}
    {input 690 pipe_victim_req_p2 {128}}
    {input 695 pipe_victim_req_p2 {130 140 156 200}}
    {input 700 pipe_victim_req_p2 {148 158}}
    {input 710 pipe_victim_req_p2 {120}}
    {input 715 pipe_victim_req_p2 {112 117 119 129 131 136 157 159}}
    {input 720 pipe_victim_req_p2 {116 124}}
    {input 725 pipe_victim_req_p2 {115 142 151 160 172 193}}
    {input 730 pipe_victim_req_p2 {113 141 143 149 152 166-168 192}}
    {input 735 pipe_victim_req_p2 {123 125 127 138 155 164 173}}
    {input 740 pipe_victim_req_p2 {118 132 139 144 175 199}}
    {input 745 pipe_victim_req_p2 {137 150 165 171}}
    {input 750 pipe_victim_req_p2 {122 163 169}}
    {input 755 pipe_victim_req_p2 {121 126 133 135 147 153 174}}
    {input 760 pipe_victim_req_p2 {145 170}}
    {input 765 pipe_victim_req_p2 {161}}
    {input 770 pipe_victim_req_p2 {114}}
    {input 775 pipe_victim_req_p2 {134 146 162}}
    {input 785 pipe_victim_req_p2 {194}}
    {input 790 pipe_victim_req_p2 {154}}
    {input 795 pipe_victim_req_p2 {84 87}}
    {input 800 pipe_victim_req_p2 {54 57 90-91 93}}
    {input 805 pipe_victim_req_p2 {18 21 27 72-73 75 85}}
    {input 810 pipe_victim_req_p2 {19 24-25 55 96 99 103 105}}
    {input 815 pipe_victim_req_p2 {37 49 66-67 69 102 108-109 111}}
    {input 820 pipe_victim_req_p2 {20 36 39 43 45 48 51 60 63 78 81 92}}
    {input 825 pipe_victim_req_p2 {33 42 61 97}}
    {input 830 pipe_victim_req_p2 {30-31 56 74 79 86 100}}
    {input 840 pipe_victim_req_p2 {17 26 38 50 68 107 110 177}}
    {input 845 pipe_victim_req_p2 {104 106}}
    {input 850 pipe_victim_req_p2 {16 62}}
    {input 855 pipe_victim_req_p2 {23 28 44 80 95 98}}
    {input 860 pipe_victim_req_p2 {32 47 53 71 83 101}}
    {input 865 pipe_victim_req_p2 {52 94}}
    {input 870 pipe_victim_req_p2 {22 35 41 46 82 88-89}}
    {input 875 pipe_victim_req_p2 {34 58 65 76}}
    {input 880 pipe_victim_req_p2 {7 64 70 178}}
    {input 885 pipe_victim_req_p2 {29 59 77 183}}
    {input 890 pipe_victim_req_p2 {0 4 9 40 185}}
    {input 895 pipe_victim_req_p2 {3 10 12 15 186}}
    {input 900 pipe_victim_req_p2 {1 11}}
    {input 905 pipe_victim_req_p2 {2 13-14 179-180 182}}
    {input 910 pipe_victim_req_p2 {5 187 190}}
    {input 920 pipe_victim_req_p2 {6 8}}
    {input 925 pipe_victim_req_p2 {188-189 191}}
    {input 930 pipe_victim_req_p2 {181}}
    {input 940 pipe_victim_req_p2 {184}}
    {input 975 pipe_victim_req_p2 {176}}
    {input 1040 pipe_victim_req_p2 {202}}
    {input 1055 pipe_victim_req_p2 {197}}
    {input 1330 pipe_victim_req_p2 {196}}
    {input 1365 pipe_victim_req_p2 {195}}
    {output 920 victim_pipe_result_p3 {3}}
    {output 990 victim_pipe_result_p3 {0}}
    {output 1010 victim_pipe_result_p3 {1}}
    {output 1195 victim_pipe_result_p3 {23}}
    {output 1200 victim_pipe_result_p3 {21}}
    {output 1210 victim_pipe_result_p3 {22}}
    {output 1220 victim_pipe_result_p3 {20}}
    {output 1465 victim_pipe_result_p3 {7}}
    {output 1470 victim_pipe_result_p3 {4 8}}
    {output 1475 victim_pipe_result_p3 {10}}
    {output 1480 victim_pipe_result_p3 {9 11}}
    {output 1490 victim_pipe_result_p3 {6 13}}
    {output 1495 victim_pipe_result_p3 {5}}
    {output 1500 victim_pipe_result_p3 {14}}
    {output 1505 victim_pipe_result_p3 {18}}
    {output 1515 victim_pipe_result_p3 {19}}
    {output 1520 victim_pipe_result_p3 {16-17}}
    {output 1530 victim_pipe_result_p3 {15}}
    {output 1535 victim_pipe_result_p3 {12}}
    {output 1580 victim_pipe_result_p3 {24}}
    {output 1595 victim_pipe_result_p3 {2}}
  }
  sfl_wbb {
    {input 1195 axi_wbb_write_req_ready {}}
    {input 725 axi_wbb_write_rsp {1}}
    {input 750 axi_wbb_write_rsp {5-6}}
    {input 755 axi_wbb_write_rsp {3}}
    {input 760 axi_wbb_write_rsp {4}}
    {input 765 axi_wbb_write_rsp {2}}
    {input 955 axi_wbb_write_rsp {0}}
    {input 800 axi_wbb_write_rsp_valid {}}
    {input 935 data_wbb_data_p5 {589}}
    {input 1030 data_wbb_data_p5 {584-588}}
    {input 1365 data_wbb_data_p5 {8-71}}
    {input 1535 data_wbb_data_p5 {1}}
    {input 1545 data_wbb_data_p5 {0 193-197}}
    {input 1550 data_wbb_data_p5 {7 198 450}}
    {input 1555 data_wbb_data_p5 {2 449 451-454}}
    {input 1560 data_wbb_data_p5 {6 321-326 466}}
    {input 1565 data_wbb_data_p5 {5 136-138 140 143-144 149 185-192 385-390 396 441-444 481 578 582-583}}
    {input 1570 data_wbb_data_p5 {207-208 253-256 264-265 339-340 342 496 512 521 527-528 532 547 563 565-568 573-576}}
    {input 1575 data_wbb_data_p5 {139 147-148 153 162-163 168 177-179 182-184 199 204 249-252 401 416 431 447 524 569-572 577 579-581}}
    {input 1580 data_wbb_data_p5 {72 151 203 226 230 241 332 335-336 369-375 377-384 392-394 433 460 494}}
    {input 1585 data_wbb_data_p5 {4 113 141-142 145-146 150 152 154-161 164-167 169-176 180-181 268 271-272 313-320 397-398 410 412-413 425-428 467-468 482 490 506 515 519-520 531 533 546 548 561-562 564}}
    {input 1590 data_wbb_data_p5 {3 79 82 90 98-100 121-131 200-202 209-217 222-225 227-229 231-232 237-240 242-248 257-263 411 464-465 479 485 487-488 493 501 503-504 516 522-523 534-537 549-552}}
    {input 1595 data_wbb_data_p5 {205-206 218-221 233-236 266-267 275-281 290-296 306-312 327 399-400 414-415 429-430 445-446 463 480 495 510-511 525-526 529-530 538-545 553-560}}
    {input 1600 data_wbb_data_p5 {83-85 114-116 305 333-334 337-338 346-353 361-368 403-408 418-423 434-439 478 492 509}}
    {input 1605 data_wbb_data_p5 {86-87 89 104 120 132-135 269-270 273-274 282-289 297-304 328-331 341 343-345 354-360 376 391 395 402 409 417 424 432 440 448 455 457-458 461-462 470-477 486 489 491 497 499-500 502 505 507-508 517-518}}
    {input 1610 data_wbb_data_p5 {76-78 80-81 91-97 105-112 456 459 469 483-484 498 513-514}}
    {input 1625 data_wbb_data_p5 {73-75}}
    {input 1630 data_wbb_data_p5 {88 101-103 117-119}}
    {input 970 pipe_stall {}}
    {input 1110 pipe_wbb_alloc_p3 {45 47}}
    {input 1125 pipe_wbb_alloc_p3 {44}}
    {input 1130 pipe_wbb_alloc_p3 {46}}
    {input 1150 pipe_wbb_alloc_p3 {49}}
    {input 1155 pipe_wbb_alloc_p3 {42}}
    {input 1160 pipe_wbb_alloc_p3 {52}}
    {input 1165 pipe_wbb_alloc_p3 {51}}
    {input 1175 pipe_wbb_alloc_p3 {43 48 50}}
    {input 1185 pipe_wbb_alloc_p3 {53}}
    {input 1280 pipe_wbb_alloc_p3 {54}}
    {input 1410 pipe_wbb_alloc_p3 {3 6-7}}
    {input 1425 pipe_wbb_alloc_p3 {4}}
    {input 1430 pipe_wbb_alloc_p3 {1-2 8-10 13}}
    {input 1440 pipe_wbb_alloc_p3 {0 5}}
    {input 1445 pipe_wbb_alloc_p3 {11-12 14-41}}
    {input 1470 pipe_wbb_lookup_p0 {26-31 33-38 41-48}}
    {input 1475 pipe_wbb_lookup_p0 {8-25 32 39-40 49}}
    {input 1485 pipe_wbb_lookup_p0 {50}}
    {input 1570 pipe_wbb_lookup_p0 {7}}
    {input 1595 pipe_wbb_lookup_p0 {0-6}}
    {output 1170 wbb_any_free {}}
    {output 1020 wbb_axi_write_req {631}}
    {output 1025 wbb_axi_write_req {626-630}}
    {output 1180 wbb_axi_write_req {0-583}}
    {output 1215 wbb_axi_write_req {585-588 590 595-608 610-612 614-624}}
    {output 1225 wbb_axi_write_req {584 589 591-594 609 613 625}}
    {output 1445 wbb_axi_write_req_valid {}}
    {output 1275 wbb_pipe_free {1}}
    {output 1305 wbb_pipe_free {0 6}}
    {output 1330 wbb_pipe_free {8}}
    {output 1335 wbb_pipe_free {9-10}}
    {output 1345 wbb_pipe_free {4 7}}
    {output 1365 wbb_pipe_free {2}}
    {output 1370 wbb_pipe_free {3 5}}
    {output 1585 wbb_pipe_free {18-19 21}}
    {output 1590 wbb_pipe_free {11 14-16 20 22}}
    {output 1600 wbb_pipe_free {13 17}}
    {output 1605 wbb_pipe_free {12 23}}
    {output 655 wbb_pipe_lookup_p1 {6}}
    {output 700 wbb_pipe_lookup_p1 {4}}
    {output 720 wbb_pipe_lookup_p1 {5}}
    {output 745 wbb_pipe_lookup_p1 {3}}
    {output 800 wbb_pipe_lookup_p1 {2}}
    {output 820 wbb_pipe_lookup_p1 {1}}
    {output 845 wbb_pipe_lookup_p1 {0}}
    {output 950 wbb_tracker_busy {8 15 30 32 51}}
    {output 955 wbb_tracker_busy {0 11 24 31 36-39 61-63}}
    {output 960 wbb_tracker_busy {48}}
    {output 965 wbb_tracker_busy {1-7 9-10 12-14 16-23 25-29 33-35 40-47 49-50 52-60}}
    {output 1040 wbb_tracker_error {8 17 54}}
    {output 1045 wbb_tracker_error {1 4 7 10 15-16 18 26 30 32-33 35 39 42-43 49 51 55-56 61}}
    {output 1050 wbb_tracker_error {6 21 24-25 34 53 58}}
    {output 1060 wbb_tracker_error {2 62}}
    {output 1065 wbb_tracker_error {3 5 12-14 20 23 27-29 36-38 41 45-46 48 52 59 63}}
    {output 1070 wbb_tracker_error {0 9 11 19 22 31 40 44 47 50 57 60}}
    {output 1425 wbb_tracker_freed {6 8 22 24 30 38 40 46 54 56}}
    {output 1430 wbb_tracker_freed {7 11 14-15 23 27 31 39 43 47 55 59 62-63}}
    {output 1435 wbb_tracker_freed {2 18 34 50}}
    {output 1440 wbb_tracker_freed {3 10 19 26 35 37 42 51 58}}
    {output 1445 wbb_tracker_freed {4-5 12-13 20-21 28-29 36 44-45 52-53 60-61}}
    {output 1450 wbb_tracker_freed {9 25 41 49 57}}
    {output 1455 wbb_tracker_freed {0-1 16-17 32-33 48}}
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
  {input 585 axi_mshr_read_rsp {522}}
  {input 590 axi_mshr_read_rsp {524}}
  {input 595 axi_mshr_read_rsp {521}}
  {input 615 axi_mshr_read_rsp {523}}
  {input 620 axi_mshr_read_rsp {525}}
  {input 660 axi_mshr_read_rsp {526}}
  {input 1135 axi_mshr_read_rsp {0}}
  {input 1140 axi_mshr_read_rsp {122 520}}
  {input 1165 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 376 382-383 391 395-398 401-402 408-411 413-414 418 423 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 485 489-490 494-495 497-500 505-506 518-519}}
  {input 1170 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
  {input 590 axi_mshr_read_rsp_valid {}}
  {input 875 data_mshr_fill_ready {}}
  {output 1045 fill_table_release_f5 {4-5}}
  {output 1055 fill_table_release_f5 {0-2}}
  {output 1060 fill_table_release_f5 {6}}
  {output 1065 fill_table_release_f5 {3}}
  {output 605 fill_table_write_f3 {6}}
  {output 1055 fill_table_write_f3 {0}}
  {output 1060 fill_table_write_f3 {3}}
  {output 1065 fill_table_write_f3 {2}}
  {output 1070 fill_table_write_f3 {4}}
  {output 1075 fill_table_write_f3 {1 5}}
  {output 425 fill_target_load_f1 {}}
  {output 550 fill_target_read_addr_f0 {5}}
  {output 555 fill_target_read_addr_f0 {3 8}}
  {output 560 fill_target_read_addr_f0 {4 6}}
  {output 565 fill_target_read_addr_f0 {1-2}}
  {output 570 fill_target_read_addr_f0 {0}}
  {output 575 fill_target_read_addr_f0 {7}}
  {output 370 fill_target_read_en_f0 {}}
  {output 1575 fill_target_wdb_room_f2 {}}
  {input 920 ingress_mshr_wdb_grant {}}
  {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
  {input 710 ingress_wdb_rdata {10-11 65-67}}
  {input 715 ingress_wdb_rdata {33-34}}
  {input 720 ingress_wdb_rdata {25 28-29 35}}
  {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
  {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
  {input 745 ingress_wdb_rdata {2}}
  {input 750 ingress_wdb_rdata {4}}
  {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {input 760 ingress_wdb_rdata {3}}
  {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {output 425 mshr_axi_read_rsp_ready {}}
  {output 1085 mshr_data_fill {530}}
  {output 1105 mshr_data_fill {524-529 531}}
  {output 1205 mshr_data_fill {0}}
  {output 1210 mshr_data_fill {362}}
  {output 1225 mshr_data_fill {7}}
  {output 1230 mshr_data_fill {474}}
  {output 1235 mshr_data_fill {169 249 269 346 392}}
  {output 1240 mshr_data_fill {9 15 235 335 485 493 497}}
  {output 1250 mshr_data_fill {2-5 370 435 463}}
  {output 1255 mshr_data_fill {1 6 49 55 73 79 163 322 354 378 386 396 410 460}}
  {output 1260 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 196 204 232 237 240 253-254 268 282 323 332 339 342 356 372 374 377 400 413 425 433 443 498 500}}
  {output 1265 mshr_data_fill {32 72 173 185 189 329-330 429 456 505}}
  {output 1270 mshr_data_fill {350}}
  {output 1275 mshr_data_fill {65 170 361 373 450 458 467 484}}
  {output 1280 mshr_data_fill {12-14 16-17 19 26 34 54 67 76 81 84 94 101 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 207 211-212 220 233 251 255 266 280 283-284 288 292 297 305 311 324 341 344 347-349 364 369 371 381 385 388 399 403-404 411 436 449 451-452 457 465 470 475 480 482 487 489 501 506 511-512 514 516}}
  {output 1285 mshr_data_fill {22-23 27 45 53 69 71 78 80 89 136-137 164 171-172 174 183 188 205 210 250 260 270 275 281 306 313 315 331 336-338 343 352 357-359 379 383 393 395 397-398 414 419 421 427 432 440-442 461 468 488}}
  {output 1290 mshr_data_fill {11 63 124 138 351 401 444 507}}
  {output 1300 mshr_data_fill {10 24 37 48 129 133 145 162 175 187 191 194 198 208 230 272 286-287 481 494}}
  {output 1305 mshr_data_fill {8 20 25 28-30 33 35-36 38-39 42-44 46-47 50-52 56-59 66 70 74-75 83 85-87 90-92 98 100 102 106 112 116-117 119-120 122 127-128 131 135 140 146 148-151 157 159 166-168 179-181 184 186 190 192-193 200 209 213-215 226-229 234 238-239 241-248 252 257-259 262-265 267 271 273-274 276 278 290-291 293-295 298-304 307-310 312 321 326-328 333-334 340 345 353 355 360 363 365-366 380 382 384 387 389-391 394 405-408 412 430 434 437 439 453-455 459 462 464 466 469 471-473 476-479 483 486 490-492 495-496 499 502-504 508-510 513 515 517-519}}
  {output 1310 mshr_data_fill {18 21 31 60 62 82 88 95-97 99 103-104 108 110-111 114 126 142 153 156 158 161 165 176 182 202 206 216-219 221-225 231 236 256 261 277 279 285 289 296 314 316-320 325 367-368 375-376 402 409 415-418 420 422-424 426 428 431 438 445-446}}
  {output 1315 mshr_data_fill {40 64 93 139 152 160 447-448}}
  {output 1555 mshr_data_fill {532}}
  {output 1605 mshr_data_fill {520-521 523}}
  {output 1610 mshr_data_fill {522}}
  {output 1240 mshr_freed {57}}
  {output 1255 mshr_freed {56}}
  {output 1260 mshr_freed {15 63}}
  {output 1265 mshr_freed {31 59}}
  {output 1270 mshr_freed {58}}
  {output 1275 mshr_freed {2}}
  {output 1280 mshr_freed {3 6}}
  {output 1285 mshr_freed {1 5}}
  {output 1290 mshr_freed {4 24}}
  {output 1295 mshr_freed {34 42-43 46 60-61}}
  {output 1300 mshr_freed {7 22-23 27 30 38 55}}
  {output 1305 mshr_freed {10-11 26 35 39 44 47}}
  {output 1310 mshr_freed {0 18-19 28-29 45 51 53-54}}
  {output 1315 mshr_freed {9 13-14 16 20-21 25 36 40 50 52 62}}
  {output 1320 mshr_freed {12 33 37 49}}
  {output 1325 mshr_freed {17 32 41}}
  {output 1330 mshr_freed {8}}
  {output 1340 mshr_freed {48}}
  {output 1145 mshr_ingress_wdb_free {1 4}}
  {output 1150 mshr_ingress_wdb_free {0 2}}
  {output 1155 mshr_ingress_wdb_free {3}}
  {output 1170 mshr_ingress_wdb_free {5}}
  {output 965 mshr_rsp_fill_push {0-532}}
  {output 1025 mshr_rsp_fill_push {533}}
  {output 1065 mshr_rsp_fill_push_valid {}}
  {input 1040 rsp_mshr_fill_freed {}}
  {input 485 table_fill_head_f1 {13-14}}
  {input 490 table_fill_head_f1 {19}}
  {input 495 table_fill_head_f1 {15 18}}
  {input 500 table_fill_head_f1 {20}}
  {input 505 table_fill_head_f1 {16}}
  {input 510 table_fill_head_f1 {17}}
  {input 1000 table_fill_head_f1 {0-12}}
  {input 505 target_fill_data_f2 {17}}
  {input 1015 target_fill_data_f2 {5-16}}
  {input 1035 target_fill_data_f2 {0-4}}
}
dict set part_port_budgets sfl_mshr_read_queue {
  {input 1170 axi_mshr_read_req_ready {}}
  {output 815 mshr_axi_read_req {9 17 20 25 30 43 47}}
  {output 820 mshr_axi_read_req {42 44-46}}
  {output 825 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-41}}
  {output 1095 mshr_axi_read_req_valid {}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
  {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
  {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
  {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
  {input 990 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28}}
  {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {73}}
  {input 1270 pipe_mshr_cmd_p3 {77-78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1300 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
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
  {input 1375 fill_table_write_f3 {6}}
  {output 1030 mshr_any_free {}}
  {output 1555 mshr_pipe_free_count {0}}
  {output 1565 mshr_pipe_free_count {3}}
  {output 1570 mshr_pipe_free_count {2}}
  {output 1590 mshr_pipe_free_count {1 4-5}}
  {output 1600 mshr_pipe_free_count {6}}
  {output 1085 mshr_pipe_free_index {2}}
  {output 1100 mshr_pipe_free_index {1}}
  {output 1115 mshr_pipe_free_index {0}}
  {output 1195 mshr_pipe_free_index {3}}
  {output 1200 mshr_pipe_free_index {5}}
  {output 1230 mshr_pipe_free_index {4}}
  {output 1475 mshr_pipe_join_ok_p3 {}}
  {output 405 mshr_pipe_lookup_p1 {2 4 9 22}}
  {output 410 mshr_pipe_lookup_p1 {0-1 3 5-6 8 11-12 14}}
  {output 415 mshr_pipe_lookup_p1 {7 10 13 15}}
  {output 445 mshr_pipe_lookup_p1 {20}}
  {output 475 mshr_pipe_lookup_p1 {21}}
  {output 500 mshr_pipe_lookup_p1 {19}}
  {output 575 mshr_pipe_lookup_p1 {18}}
  {output 600 mshr_pipe_lookup_p1 {17}}
  {output 635 mshr_pipe_lookup_p1 {16}}
  {input 720 pipe_mshr_check_p2 {45}}
  {input 740 pipe_mshr_check_p2 {43}}
  {input 765 pipe_mshr_check_p2 {48}}
  {input 810 pipe_mshr_check_p2 {44}}
  {input 815 pipe_mshr_check_p2 {46}}
  {input 865 pipe_mshr_check_p2 {47}}
  {input 910 pipe_mshr_check_p2 {27}}
  {input 920 pipe_mshr_check_p2 {17 40}}
  {input 925 pipe_mshr_check_p2 {3 5 7 14 20 38}}
  {input 930 pipe_mshr_check_p2 {8 19 21 29 31 37 39}}
  {input 935 pipe_mshr_check_p2 {9}}
  {input 940 pipe_mshr_check_p2 {23 35}}
  {input 945 pipe_mshr_check_p2 {25-26}}
  {input 950 pipe_mshr_check_p2 {6 22 41}}
  {input 960 pipe_mshr_check_p2 {2 10-13 15-16 18 28 30 32-34 36 42}}
  {input 975 pipe_mshr_check_p2 {0}}
  {input 980 pipe_mshr_check_p2 {4}}
  {input 985 pipe_mshr_check_p2 {1 24}}
  {input 1075 pipe_mshr_check_p2 {50}}
  {input 1385 pipe_mshr_check_p2 {49}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
  {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
  {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
  {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
  {input 990 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28}}
  {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {73}}
  {input 1270 pipe_mshr_cmd_p3 {77-78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1300 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 410 pipe_mshr_lookup_p1 {4}}
  {input 420 pipe_mshr_lookup_p1 {1 3 5 7}}
  {input 425 pipe_mshr_lookup_p1 {0}}
  {input 430 pipe_mshr_lookup_p1 {51}}
  {input 435 pipe_mshr_lookup_p1 {2 6 50 52-53}}
  {input 465 pipe_mshr_lookup_p1 {54}}
  {input 470 pipe_mshr_lookup_p1 {9}}
  {input 475 pipe_mshr_lookup_p1 {8}}
  {input 505 pipe_mshr_lookup_p1 {15 17 20 23 25-26 30 43 46 48}}
  {input 510 pipe_mshr_lookup_p1 {11-13 19 21 24 28-29 42 45 47}}
  {input 515 pipe_mshr_lookup_p1 {10 18 22 27 31-32 36 38-39 44 49}}
  {input 520 pipe_mshr_lookup_p1 {16 37}}
  {input 525 pipe_mshr_lookup_p1 {14 34 41}}
  {input 530 pipe_mshr_lookup_p1 {33 35 40}}
  {input 705 pipe_mshr_lookup_p1 {55}}
  {output 980 table_fill_head_f1 {0-12}}
  {output 1475 table_fill_head_f1 {17}}
  {output 1480 table_fill_head_f1 {16 20}}
  {output 1485 table_fill_head_f1 {15 18}}
  {output 1495 table_fill_head_f1 {19}}
  {output 1500 table_fill_head_f1 {13-14}}
  {output 1005 table_target_slots {81 96 99 102 105 114-115 117 126 129}}
  {output 1010 table_target_slots {82 100 103 106 108-109 111-112 118 120-121 123-124 127 130 132-133 135 138-139 141}}
  {output 1015 table_target_slots {78-79 97 136 142}}
  {output 1020 table_target_slots {0 3 9 15 21 48 51 66-67 69 72 75 87 171}}
  {output 1025 table_target_slots {4 6-7 10 12-13 16 18-19 22 24 27 30-31 33-34 36-37 39-40 42-43 45 49 52 54-55 57 60-61 63-64 70 73 76 84-85 88 90-91 93 122 125 128 134 137 140 143-144 153 156-157 159-160 162-163 165 168-169 172 174-175 177 180-181 183 186 189-190}}
  {output 1030 table_target_slots {1 25 28 46 58 94 131 145 147-148 150-151 154 166 178 184 187}}
  {output 1035 table_target_slots {98 110 113 116}}
  {output 1040 table_target_slots {74 77 80 101 104 107 119 146 149 152 158 164 167 170 176 179 182 185 188}}
  {output 1045 table_target_slots {2 8 14 20 26 29 32 35 38 41 44 47 50 59 62 68 83 86 89 92 95 155 161 173 191}}
  {output 1050 table_target_slots {5 11 17 23 53 56 65 71}}
}
dict set part_port_budgets sfl_mshr_targets {
  {input 1555 fill_target_load_f1 {}}
  {input 1405 fill_target_read_addr_f0 {7}}
  {input 1415 fill_target_read_addr_f0 {0-2}}
  {input 1420 fill_target_read_addr_f0 {4}}
  {input 1425 fill_target_read_addr_f0 {3 6 8}}
  {input 1430 fill_target_read_addr_f0 {5}}
  {input 1610 fill_target_read_en_f0 {}}
  {input 405 fill_target_wdb_room_f2 {}}
  {output 875 mshr_ingress_wdb_read {4}}
  {output 880 mshr_ingress_wdb_read {0-3}}
  {output 1345 mshr_ingress_wdb_read {5}}
  {input 920 pipe_mshr_cmd_p3 {17}}
  {input 950 pipe_mshr_cmd_p3 {49 53 65 69 71}}
  {input 955 pipe_mshr_cmd_p3 {40-44 48 51-52 54-55 58-59 61-63 70 72}}
  {input 960 pipe_mshr_cmd_p3 {33 35 39 47 67-68}}
  {input 965 pipe_mshr_cmd_p3 {31-32 34 36-38 45-46 50 56-57 60 64 66}}
  {input 990 pipe_mshr_cmd_p3 {30}}
  {input 1010 pipe_mshr_cmd_p3 {23 28}}
  {input 1020 pipe_mshr_cmd_p3 {24-27 29}}
  {input 1030 pipe_mshr_cmd_p3 {0-4}}
  {input 1035 pipe_mshr_cmd_p3 {5-16}}
  {input 1245 pipe_mshr_cmd_p3 {79}}
  {input 1250 pipe_mshr_cmd_p3 {80}}
  {input 1260 pipe_mshr_cmd_p3 {74}}
  {input 1265 pipe_mshr_cmd_p3 {73}}
  {input 1270 pipe_mshr_cmd_p3 {77-78}}
  {input 1290 pipe_mshr_cmd_p3 {18}}
  {input 1300 pipe_mshr_cmd_p3 {76}}
  {input 1305 pipe_mshr_cmd_p3 {75}}
  {input 1320 pipe_mshr_cmd_p3 {21-22}}
  {input 1325 pipe_mshr_cmd_p3 {19}}
  {input 1330 pipe_mshr_cmd_p3 {20}}
  {input 935 table_target_slots {2 5 8 11 14 17 20 23 29 35 38 41 44 50 53 56 59 62 65 68 71 83 89 92 155 161 173 191}}
  {input 940 table_target_slots {26 32 47 74 77 80 86 95 101 107 146 149 152 158 167 170 176 179 182 185 188}}
  {input 945 table_target_slots {98 104 110 113 116 119 164}}
  {input 950 table_target_slots {1 46 147-148 150-151 154 166 178 184}}
  {input 955 table_target_slots {4 7 10 13 16 18-19 22 24-25 28 30-31 34 36-37 40 42-43 45 49 52 55 57-58 61 64 73 76 84-85 88 90-91 93-94 122 125 128 131 134 137 140 143-145 153 156-157 160 162-163 165 168-169 172 174-175 177 180-181 183 186-187 189-190}}
  {input 960 table_target_slots {0 3 6 9 12 15 21 27 33 39 48 51 54 60 63 66-67 69-70 72 75 87 159 171}}
  {input 965 table_target_slots {78-79 97}}
  {input 970 table_target_slots {82 100 103 106 109 112 118 120-121 124 130 132 136 139 141-142}}
  {input 975 table_target_slots {81 96 99 102 105 108 111 114-115 117 123 126-127 129 133 135 138}}
  {output 945 target_fill_data_f2 {0-4}}
  {output 965 target_fill_data_f2 {5-16}}
  {output 1475 target_fill_data_f2 {17}}
}
# END GENERATED PART BUDGETS sfl_mshr
# BEGIN GENERATED PART BUDGETS sfl_ingress
# Written by syn/port_budget.py --parent sfl_ingress from the synthesized port timing
# of its parts and its own budgets above, with 100 ps of route between parts.
dict set part_port_budgets sfl_ingress_issue {
  {output 705 ingress_pipe_op_p0 {64}}
  {output 735 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
  {output 750 ingress_pipe_op_p0 {69-71}}
  {output 860 ingress_pipe_op_p0 {140 142}}
  {output 875 ingress_pipe_op_p0 {143}}
  {output 885 ingress_pipe_op_p0 {54-55}}
  {output 890 ingress_pipe_op_p0 {141}}
  {output 895 ingress_pipe_op_p0 {144}}
  {output 910 ingress_pipe_op_p0 {3}}
  {output 915 ingress_pipe_op_p0 {28-51 53 139}}
  {output 920 ingress_pipe_op_p0 {52}}
  {output 930 ingress_pipe_op_p0 {0-2}}
  {output 975 ingress_pipe_op_p0 {78-81 110-111 118-133 135}}
  {output 980 ingress_pipe_op_p0 {112-117 134 136-137}}
  {output 995 ingress_pipe_op_p0 {138}}
  {output 1025 ingress_pipe_op_p0 {101 109}}
  {output 1035 ingress_pipe_op_p0 {94-100 102-108}}
  {output 1190 ingress_pipe_op_p0 {11}}
  {output 1200 ingress_pipe_op_p0 {8-10}}
  {output 1220 ingress_pipe_op_p0 {4-7}}
  {output 1225 ingress_pipe_op_p0 {19}}
  {output 1230 ingress_pipe_op_p0 {27}}
  {output 1235 ingress_pipe_op_p0 {12-18}}
  {output 1240 ingress_pipe_op_p0 {20-26 57}}
  {output 1245 ingress_pipe_op_p0 {56}}
  {output 1285 ingress_pipe_op_p0 {58 145}}
  {output 1295 ingress_pipe_op_p0 {146}}
  {input 995 ingress_table_accept {}}
  {output 400 issue_table_pick {4 6 12 15 21 28 30}}
  {output 405 issue_table_pick {0 5 7 11 13-14 17 25 27 31}}
  {output 410 issue_table_pick {1 9-10 20 23-24 26 29}}
  {output 415 issue_table_pick {3 8 16 18-19 22}}
  {output 420 issue_table_pick {2}}
  {input 560 lock_issue_maint_taken {}}
  {input 745 lock_issue_maint_wins {}}
  {input 605 maint_ingress_op {58}}
  {input 655 maint_ingress_op {19 27}}
  {input 660 maint_ingress_op {18 20-21 26 57}}
  {input 665 maint_ingress_op {24}}
  {input 670 maint_ingress_op {56}}
  {input 675 maint_ingress_op {12-13}}
  {input 680 maint_ingress_op {16 22 25}}
  {input 685 maint_ingress_op {23}}
  {input 690 maint_ingress_op {4 11}}
  {input 695 maint_ingress_op {5 8 10 14}}
  {input 700 maint_ingress_op {17}}
  {input 705 maint_ingress_op {15}}
  {input 710 maint_ingress_op {6}}
  {input 715 maint_ingress_op {9}}
  {input 720 maint_ingress_op {7}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {input 645 store_issue_req_p0 {40 44}}
  {input 650 store_issue_req_p0 {35-37 39 43 45-48}}
  {input 655 store_issue_req_p0 {38 41 49}}
  {input 660 store_issue_req_p0 {42 50}}
  {input 670 store_issue_req_p0 {79}}
  {input 675 store_issue_req_p0 {53 57-58 63 66 76}}
  {input 680 store_issue_req_p0 {19-22 51-52 54-55 59-62 64-65 67-69 71-72 74-75 77}}
  {input 685 store_issue_req_p0 {56 70 73 78}}
  {input 790 store_issue_req_p0 {10 12}}
  {input 795 store_issue_req_p0 {4 11 27 31 33-34}}
  {input 800 store_issue_req_p0 {0-3 6-9 13-18 23-26 29-30 32}}
  {input 805 store_issue_req_p0 {28}}
  {input 815 store_issue_req_p0 {5}}
  {input 885 table_ingress_accept_index {3}}
  {input 905 table_ingress_accept_index {4}}
  {input 925 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {1}}
  {input 1055 table_ingress_accept_index {0}}
  {input 940 table_issue_free {5}}
  {input 950 table_issue_free {3}}
  {input 960 table_issue_free {8 14-15}}
  {input 965 table_issue_free {4 18}}
  {input 985 table_issue_free {7}}
  {input 990 table_issue_free {16}}
  {input 995 table_issue_free {26-28}}
  {input 1005 table_issue_free {0}}
  {input 1010 table_issue_free {9-10 22 24}}
  {input 1015 table_issue_free {31}}
  {input 1020 table_issue_free {1}}
  {input 1030 table_issue_free {6 20}}
  {input 1035 table_issue_free {23 25}}
  {input 1040 table_issue_free {17}}
  {input 1045 table_issue_free {21 30}}
  {input 1050 table_issue_free {19 29}}
  {input 1060 table_issue_free {2}}
  {input 1095 table_issue_free {12}}
  {input 1115 table_issue_free {11}}
  {input 1120 table_issue_free {13}}
  {input 910 table_issue_ready {0}}
  {input 915 table_issue_ready {13 16}}
  {input 920 table_issue_ready {1 3 12 28}}
  {input 925 table_issue_ready {6 10 19 25 29 31}}
  {input 930 table_issue_ready {15 18 30}}
  {input 945 table_issue_ready {2 8 20 22 24}}
  {input 950 table_issue_ready {5 11 21}}
  {input 955 table_issue_ready {9 17 23 26}}
  {input 960 table_issue_ready {4 7 14 27}}
  {input 820 table_issue_valid {20}}
  {input 825 table_issue_valid {24 28}}
  {input 830 table_issue_valid {22}}
  {input 835 table_issue_valid {4 18 21 26-27 29-30}}
  {input 840 table_issue_valid {2 6 8 14 23}}
  {input 845 table_issue_valid {0-1 3 5 10 12-13 15 17}}
  {input 850 table_issue_valid {7 9 11 16 19 25}}
  {input 865 table_issue_valid {31}}
}
dict set part_port_budgets sfl_ingress_mesh {
  {output 920 ingress_err_event {88}}
  {output 940 ingress_err_event {86}}
  {output 955 ingress_err_event {43-84}}
  {output 960 ingress_err_event {16-27 85}}
  {output 965 ingress_err_event {32-39 87}}
  {output 990 ingress_err_event {89}}
  {output 1020 ingress_err_event {0-15 28-31 40-42}}
  {output 905 ingress_req_err_event {88}}
  {output 925 ingress_req_err_event {86}}
  {output 960 ingress_req_err_event {8-10 16-27 43-84}}
  {output 1005 ingress_req_err_event {89}}
  {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
  {input 845 maint_ingress_init_done {}}
  {output 850 mesh_lock_accept_set {5 7}}
  {output 870 mesh_lock_accept_set {4}}
  {output 875 mesh_lock_accept_set {1-3 6}}
  {output 890 mesh_lock_accept_set {0}}
  {input 560 mesh_req_addr {0-41}}
  {input 560 mesh_req_opcode {0-2}}
  {input 560 mesh_req_partition {0-3}}
  {input 560 mesh_req_prefetch {}}
  {input 560 mesh_req_signature {0-11}}
  {input 560 mesh_req_txn_id {0-11}}
  {input 560 mesh_req_valid {}}
  {output 985 mesh_table_accept {}}
  {output 765 mesh_table_accept_data {}}
  {output 840 mesh_table_pair {}}
  {output 885 mesh_table_pair_entry {4}}
  {output 895 mesh_table_pair_entry {3}}
  {output 900 mesh_table_pair_entry {0-2}}
  {output 515 mesh_table_req {0-4}}
  {output 735 mesh_table_req {18}}
  {output 755 mesh_table_req {77-79}}
  {output 760 mesh_table_req {23-34}}
  {output 765 mesh_table_req {6-17 19-22}}
  {output 900 mesh_table_req {5}}
  {output 1180 mesh_table_req {61}}
  {output 1185 mesh_table_req {45 49 56}}
  {output 1190 mesh_table_req {52 72}}
  {output 1195 mesh_table_req {46 51 69 71 74 76}}
  {output 1200 mesh_table_req {50 53-54 57 59-60 62-63 65-68 70 73}}
  {output 1205 mesh_table_req {35 37-39 42 44 47 55 58 64 75}}
  {output 1210 mesh_table_req {36 43}}
  {output 1215 mesh_table_req {40-41 48}}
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
  {input 1005 table_credit_free {}}
  {input 885 table_ingress_accept_index {3}}
  {input 905 table_ingress_accept_index {4}}
  {input 925 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {1}}
  {input 1055 table_ingress_accept_index {0}}
  {input 665 table_ingress_space {}}
  {input 1275 wdb_credit_free_count {1}}
  {input 1455 wdb_credit_free_count {0}}
  {input 695 wdb_ingress_space {}}
  {input 830 wdb_ingress_store_index {1-2}}
  {input 835 wdb_ingress_store_index {4}}
  {input 840 wdb_ingress_store_index {3}}
  {input 875 wdb_ingress_store_index {0}}
}
dict set part_port_budgets sfl_maint_lock {
  {input 1090 ingress_lock_accept_set {0}}
  {input 1105 ingress_lock_accept_set {1-3}}
  {input 1110 ingress_lock_accept_set {4 6}}
  {input 1130 ingress_lock_accept_set {5 7}}
  {output 315 ingress_maint_op_taken {}}
  {input 995 ingress_table_accept {}}
  {input 1560 issue_lock_pick {2}}
  {input 1565 issue_lock_pick {3 16 18}}
  {input 1570 issue_lock_pick {1 8-10 19-20 22-24 26 29}}
  {input 1575 issue_lock_pick {0 5 7 11 13-14 17 25 27 31}}
  {input 1580 issue_lock_pick {4 12 15 28 30}}
  {input 1585 issue_lock_pick {6 21}}
  {output 1235 lock_issue_maint_wins {}}
  {output 1550 lock_table_block {4-5 27}}
  {output 1555 lock_table_block {7 11 14 23}}
  {output 1560 lock_table_block {2 8-9 17 20 22 24 26}}
  {output 1565 lock_table_block {0-1 10 12 21 25}}
  {output 1570 lock_table_block {15}}
  {output 1575 lock_table_block {3 6 13 19 28 30-31}}
  {output 1580 lock_table_block {16 18 29}}
  {input 605 maint_ingress_op {58}}
  {input 655 maint_ingress_op {19 27}}
  {input 660 maint_ingress_op {18 20-21 26 57}}
  {input 665 maint_ingress_op {24}}
  {input 670 maint_ingress_op {56}}
  {input 675 maint_ingress_op {12-13}}
  {input 680 maint_ingress_op {16 22 25}}
  {input 685 maint_ingress_op {23}}
  {input 690 maint_ingress_op {4 11}}
  {input 695 maint_ingress_op {5 8 10 14}}
  {input 700 maint_ingress_op {17}}
  {input 705 maint_ingress_op {15}}
  {input 710 maint_ingress_op {6}}
  {input 715 maint_ingress_op {9}}
  {input 720 maint_ingress_op {7}}
  {input 1090 maint_ingress_op {0-3}}
  {input 1120 maint_ingress_op {28-29 39}}
  {input 1125 maint_ingress_op {30-38 40-47}}
  {input 1135 maint_ingress_op {48-55}}
  {input 745 maint_ingress_op_valid {}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {input 885 table_ingress_accept_index {3}}
  {input 905 table_ingress_accept_index {4}}
  {input 925 table_ingress_accept_index {2}}
  {input 980 table_ingress_accept_index {1}}
  {input 1055 table_ingress_accept_index {0}}
  {input 820 table_issue_valid {20}}
  {input 825 table_issue_valid {24 28}}
  {input 830 table_issue_valid {22}}
  {input 835 table_issue_valid {4 18 21 26-27 29-30}}
  {input 840 table_issue_valid {2 6 8 14 23}}
  {input 845 table_issue_valid {0-1 3 5 10 12-13 15 17}}
  {input 850 table_issue_valid {7 9 11 16 19 25}}
  {input 865 table_issue_valid {31}}
  {input 1105 table_lock_any_ready {}}
  {input 970 table_lock_in_flight {16}}
  {input 985 table_lock_in_flight {19 31}}
  {input 1000 table_lock_in_flight {9}}
  {input 1005 table_lock_in_flight {12 24}}
  {input 1015 table_lock_in_flight {3 27}}
  {input 1020 table_lock_in_flight {1 6 17}}
  {input 1025 table_lock_in_flight {2 10 14 26}}
  {input 1030 table_lock_in_flight {25}}
  {input 1040 table_lock_in_flight {0 23}}
  {input 1045 table_lock_in_flight {29}}
  {input 1055 table_lock_in_flight {7 11 13}}
  {input 1060 table_lock_in_flight {15 18 21 28}}
  {input 1065 table_lock_in_flight {5 22}}
  {input 1080 table_lock_in_flight {8}}
  {input 1085 table_lock_in_flight {4 20}}
  {input 1095 table_lock_in_flight {30}}
  {input 815 table_lock_set {0 2 18 22}}
  {input 825 table_lock_set {8 12-13}}
  {input 830 table_lock_set {9 14}}
  {input 835 table_lock_set {15 154 156-157 159 180 246}}
  {input 840 table_lock_set {6 116 144 147 149-152 158 176 181 242}}
  {input 845 table_lock_set {5 7 10 20 64-65 68-71 75 89-95 112 119 179 241}}
  {input 850 table_lock_set {1 3-4 19 23 50 73 77 81 88 117 177 182 186 190 235 240 247}}
  {input 855 table_lock_set {17 21 55 67 72 76 78 113-114 153 155 178 183 187-188 201 212 244}}
  {input 860 table_lock_set {16 48-49 53 61 74 82 84 115 184-185 200 203 207}}
  {input 865 table_lock_set {52 54 56 60 62-63 79 87 118 189 205 210 213-215}}
  {input 870 table_lock_set {86 136-137 142-143 145 232 234 237-238}}
  {input 875 table_lock_set {11 24 51 57 66 85 138 141 191 204 209 211 239}}
  {input 880 table_lock_set {25-26 29 31 139-140 174-175 236 243 245}}
  {input 885 table_lock_set {30 40 43 45-47 83 105 111 121-123 125 127 146 169 172-173 224 228}}
  {input 890 table_lock_set {27-28 42 104 106-110 120 124 126 168 170-171 226-227 229-230}}
  {input 895 table_lock_set {41 44 128 192-197 199 251-255}}
  {input 900 table_lock_set {33-34 36-37 58-59 97-98 100-101 130-133 148 160-162 164 166-167 202 216 218-223 225 233 249-250}}
  {input 905 table_lock_set {32 38-39 80 96 99 102 129 134-135 163 165 206 231}}
  {input 910 table_lock_set {103 198 248}}
  {input 915 table_lock_set {208 217}}
  {input 920 table_lock_set {35}}
}
dict set part_port_budgets sfl_req_store {
  {input 995 ingress_store_accept {}}
  {input 1140 ingress_store_pair {}}
  {input 1080 ingress_store_pair_entry {0}}
  {input 1085 ingress_store_pair_entry {1-3}}
  {input 1095 ingress_store_pair_entry {4}}
  {input 830 ingress_store_pair_wdb {1-2}}
  {input 835 ingress_store_pair_wdb {4}}
  {input 840 ingress_store_pair_wdb {3}}
  {input 875 ingress_store_pair_wdb {0}}
  {input 765 ingress_store_req {40-41 48}}
  {input 770 ingress_store_req {36}}
  {input 775 ingress_store_req {35 37-39 42-44 47 55 58 64 75}}
  {input 780 ingress_store_req {50 53-54 59-60 62-63 65 67-68 70 73}}
  {input 785 ingress_store_req {46 51 57 66 69 71 74}}
  {input 790 ingress_store_req {72 76}}
  {input 795 ingress_store_req {45 49 52 56}}
  {input 800 ingress_store_req {61}}
  {input 1080 ingress_store_req {5}}
  {input 1220 ingress_store_req {6-17 19-34}}
  {input 1225 ingress_store_req {77-79}}
  {input 1245 ingress_store_req {18}}
  {input 1465 ingress_store_req {0-4}}
  {input 1560 issue_store_pick {2}}
  {input 1565 issue_store_pick {3 16 18}}
  {input 1570 issue_store_pick {1 8-10 19-20 22-24 26 29}}
  {input 1575 issue_store_pick {0 5 7 11 13-14 17 25 27 31}}
  {input 1580 issue_store_pick {4 12 15 28 30}}
  {input 1585 issue_store_pick {6 21}}
  {input 880 pipe_ingress_hold {}}
  {input 995 pipe_stall {}}
  {output 1165 store_issue_req_p0 {5}}
  {output 1175 store_issue_req_p0 {28}}
  {output 1180 store_issue_req_p0 {0-3 6-9 13-18 23-25 30 32}}
  {output 1185 store_issue_req_p0 {4 26-27 29 31 33-34}}
  {output 1190 store_issue_req_p0 {10-12}}
  {output 1295 store_issue_req_p0 {70 73}}
  {output 1300 store_issue_req_p0 {19-22 51-52 55-56 59-60 62 64-65 67-69 71-72 74-75 77-78}}
  {output 1305 store_issue_req_p0 {53-54 57-58 61 63 66 76}}
  {output 1310 store_issue_req_p0 {79}}
  {output 1320 store_issue_req_p0 {42 50}}
  {output 1325 store_issue_req_p0 {38 41 49}}
  {output 1330 store_issue_req_p0 {36-37 39 43 46 48}}
  {output 1335 store_issue_req_p0 {35 40 44-45 47}}
  {output 605 store_table_line_hit {13 18}}
  {output 610 store_table_line_hit {23}}
  {output 620 store_table_line_hit {6-7 29}}
  {output 625 store_table_line_hit {1-2 16 19}}
  {output 630 store_table_line_hit {11 17 22 30}}
  {output 635 store_table_line_hit {12 25}}
  {output 640 store_table_line_hit {9 20 26-27}}
  {output 645 store_table_line_hit {0 4}}
  {output 650 store_table_line_hit {8}}
  {output 655 store_table_line_hit {10 14-15 28}}
  {output 660 store_table_line_hit {3 5 24}}
  {output 690 store_table_line_hit {31}}
  {output 700 store_table_line_hit {21}}
  {input 885 table_store_accept_index {3}}
  {input 905 table_store_accept_index {4}}
  {input 925 table_store_accept_index {2}}
  {input 980 table_store_accept_index {1}}
  {input 1055 table_store_accept_index {0}}
}
dict set part_port_budgets sfl_req_table {
  {input 995 ingress_table_accept {}}
  {input 1215 ingress_table_accept_data {}}
  {input 1140 ingress_table_pair {}}
  {input 1080 ingress_table_pair_entry {0}}
  {input 1085 ingress_table_pair_entry {1-3}}
  {input 1095 ingress_table_pair_entry {4}}
  {input 765 ingress_table_req {40-41 48}}
  {input 770 ingress_table_req {36}}
  {input 775 ingress_table_req {35 37-39 42-44 47 55 58 64 75}}
  {input 780 ingress_table_req {50 53-54 59-60 62-63 65 67-68 70 73}}
  {input 785 ingress_table_req {46 51 57 66 69 71 74}}
  {input 790 ingress_table_req {72 76}}
  {input 795 ingress_table_req {45 49 52 56}}
  {input 800 ingress_table_req {61}}
  {input 1080 ingress_table_req {5}}
  {input 1220 ingress_table_req {6-17 19-34}}
  {input 1225 ingress_table_req {77-79}}
  {input 1245 ingress_table_req {18}}
  {input 1465 ingress_table_req {0-4}}
  {input 1560 issue_table_pick {2}}
  {input 1565 issue_table_pick {3 16 18}}
  {input 1570 issue_table_pick {1 8-10 19-20 22-24 26 29}}
  {input 1575 issue_table_pick {0 5 7 11 13-14 17 25 27 31}}
  {input 1580 issue_table_pick {4 12 15 28 30}}
  {input 1585 issue_table_pick {6 21}}
  {input 405 lock_table_block {16 18-19 28-31}}
  {input 410 lock_table_block {3 6 13 15}}
  {input 415 lock_table_block {0-1 10 12 25}}
  {input 420 lock_table_block {2 17 20-21 24 26}}
  {input 425 lock_table_block {7-9 11 14 22-23}}
  {input 430 lock_table_block {4-5 27}}
  {input 845 maint_ingress_init_done {}}
  {input 880 pipe_ingress_hold {}}
  {input 1050 pipe_ingress_outcome_p3 {11-15}}
  {input 1120 pipe_ingress_outcome_p3 {0}}
  {input 1160 pipe_ingress_outcome_p3 {1}}
  {input 1180 pipe_ingress_outcome_p3 {2}}
  {input 1260 pipe_ingress_outcome_p3 {3}}
  {input 1290 pipe_ingress_outcome_p3 {5}}
  {input 1330 pipe_ingress_outcome_p3 {4}}
  {input 1350 pipe_ingress_outcome_p3 {16}}
  {input 1400 pipe_ingress_outcome_p3 {7}}
  {input 1420 pipe_ingress_outcome_p3 {8}}
  {input 1450 pipe_ingress_outcome_p3 {6}}
  {input 1465 pipe_ingress_outcome_p3 {10}}
  {input 1530 pipe_ingress_outcome_p3 {9}}
  {input 995 pipe_stall {}}
  {input 1280 store_table_line_hit {21}}
  {input 1295 store_table_line_hit {31}}
  {input 1320 store_table_line_hit {3 5 24}}
  {input 1325 store_table_line_hit {10 14-15 28}}
  {input 1330 store_table_line_hit {8}}
  {input 1335 store_table_line_hit {0}}
  {input 1340 store_table_line_hit {4 9 26-27}}
  {input 1345 store_table_line_hit {12 20 25}}
  {input 1350 store_table_line_hit {11 17 22 30}}
  {input 1355 store_table_line_hit {2 16 19}}
  {input 1360 store_table_line_hit {1 6-7}}
  {input 1365 store_table_line_hit {29}}
  {input 1370 store_table_line_hit {23}}
  {input 1375 store_table_line_hit {13 18}}
  {output 975 table_credit_free {}}
  {output 925 table_ingress_accept_index {0}}
  {output 1000 table_ingress_accept_index {1}}
  {output 1055 table_ingress_accept_index {2}}
  {output 1075 table_ingress_accept_index {4}}
  {output 1100 table_ingress_accept_index {3}}
  {output 1315 table_ingress_space {}}
  {output 860 table_issue_free {13}}
  {output 865 table_issue_free {11}}
  {output 885 table_issue_free {12}}
  {output 920 table_issue_free {2}}
  {output 930 table_issue_free {29}}
  {output 935 table_issue_free {19}}
  {output 940 table_issue_free {21 30}}
  {output 945 table_issue_free {17 25}}
  {output 950 table_issue_free {6 20 23}}
  {output 960 table_issue_free {1}}
  {output 965 table_issue_free {31}}
  {output 970 table_issue_free {22 24}}
  {output 975 table_issue_free {0 9-10}}
  {output 985 table_issue_free {27-28}}
  {output 990 table_issue_free {26}}
  {output 995 table_issue_free {7 16}}
  {output 1015 table_issue_free {4 18}}
  {output 1020 table_issue_free {8 14-15}}
  {output 1030 table_issue_free {3}}
  {output 1040 table_issue_free {5}}
  {output 1020 table_issue_ready {4 7 27}}
  {output 1025 table_issue_ready {9 14 17 23 26}}
  {output 1030 table_issue_ready {5 11 21}}
  {output 1035 table_issue_ready {2 8 20 22 24}}
  {output 1050 table_issue_ready {15 18 30}}
  {output 1055 table_issue_ready {6 10 19 25 29}}
  {output 1060 table_issue_ready {1 12 28 31}}
  {output 1065 table_issue_ready {3 13 16}}
  {output 1070 table_issue_ready {0}}
  {output 1115 table_issue_valid {31}}
  {output 1130 table_issue_valid {7 9 11 19 25}}
  {output 1135 table_issue_valid {1 3 5 10 12-13 16-17}}
  {output 1140 table_issue_valid {0 6 8 14-15 23}}
  {output 1145 table_issue_valid {2 4 21 27 29-30}}
  {output 1150 table_issue_valid {18 22 26}}
  {output 1155 table_issue_valid {28}}
  {output 1160 table_issue_valid {20 24}}
  {output 875 table_lock_any_ready {}}
  {output 885 table_lock_in_flight {30}}
  {output 895 table_lock_in_flight {4 20}}
  {output 905 table_lock_in_flight {8}}
  {output 915 table_lock_in_flight {5}}
  {output 920 table_lock_in_flight {15 18 21-22 28}}
  {output 925 table_lock_in_flight {7 11}}
  {output 930 table_lock_in_flight {13}}
  {output 935 table_lock_in_flight {29}}
  {output 940 table_lock_in_flight {0 23}}
  {output 950 table_lock_in_flight {25}}
  {output 955 table_lock_in_flight {2 10 14 26}}
  {output 960 table_lock_in_flight {1 17}}
  {output 965 table_lock_in_flight {3 6 27}}
  {output 975 table_lock_in_flight {12 24}}
  {output 980 table_lock_in_flight {9}}
  {output 995 table_lock_in_flight {31}}
  {output 1000 table_lock_in_flight {19}}
  {output 1010 table_lock_in_flight {16}}
  {output 1060 table_lock_set {35}}
  {output 1065 table_lock_set {208 217}}
  {output 1070 table_lock_set {103 248}}
  {output 1075 table_lock_set {32 39 80 96 99 102 129 134-135 198 206}}
  {output 1080 table_lock_set {33-34 36 38 58-59 97-98 100-101 130-131 133 148 160-167 202 216 218-223 225 231 233}}
  {output 1085 table_lock_set {37 41 44 132 192 194-197 199 249-255}}
  {output 1090 table_lock_set {42 106-108 110 120 124 126 128 168 171 193 226-227 229-230}}
  {output 1095 table_lock_set {27-28 30 40 43 45-47 104-105 109 111 121 123 125 146 170 172 224 228}}
  {output 1100 table_lock_set {25-26 29 31 83 122 127 139-140 169 173-175 243 245}}
  {output 1105 table_lock_set {24 57 66 85 138 204 209 211 236 239}}
  {output 1110 table_lock_set {11 51 86 136-137 141-143 145 191 232 234 237}}
  {output 1115 table_lock_set {56 60 62-63 79 87 118 189 205 210 213-215 238}}
  {output 1120 table_lock_set {48-49 52 54 61 74 82 115 184-185 200 203}}
  {output 1125 table_lock_set {16-17 53 55 67 72 76 84 114 153 178 183 187 201 207 212 244}}
  {output 1130 table_lock_set {1 3-4 19 21 23 50 73 77-78 81 113 117 155 177 182 186 188 190 235 240 247}}
  {output 1135 table_lock_set {5 7 10 20 64-65 68-69 71 75 88-95 119 179 241}}
  {output 1140 table_lock_set {70 112 116 144 147 149 151-152 158 176 181 242}}
  {output 1145 table_lock_set {6 15 150 154 156-157 159 180 246}}
  {output 1150 table_lock_set {9}}
  {output 1155 table_lock_set {8 12-14}}
  {output 1165 table_lock_set {0 2 18 22}}
  {input 525 wake {3-4 19-20 35-36 51-52}}
  {input 530 wake {12 28 44 60}}
  {input 535 wake {6-8 13 15-16 22-24 29 31-32 38-40 45 47-48 54-56 61 63-64}}
  {input 540 wake {5 21 37 53}}
  {input 545 wake {10 14 17-18 25-26 30 33-34 41-42 46 50 58 62 65-66}}
  {input 550 wake {9 11 27 43 49 57 59}}
  {input 640 wake {115}}
  {input 650 wake {75}}
  {input 655 wake {84 99}}
  {input 660 wake {79 100 104 108 116}}
  {input 665 wake {76 80-81 87-88 92 107 119}}
  {input 670 wake {67 83 85-86 95-96 103 112 117-118 120-121 129}}
  {input 675 wake {77-78 93 102 111 114}}
  {input 680 wake {74 89-90 94 97 106}}
  {input 685 wake {101 105 109-110 113 122 127-128}}
  {input 690 wake {91}}
  {input 695 wake {68 71-72}}
  {input 700 wake {70}}
  {input 705 wake {69 73}}
  {input 710 wake {125}}
  {input 715 wake {98}}
  {input 720 wake {82 126 130}}
  {input 725 wake {123}}
  {input 745 wake {124}}
  {input 750 wake {1}}
  {input 755 wake {0}}
  {input 950 wake {2}}
}
dict set part_port_budgets sfl_wdb {
  {input 840 data_ingress_wdb_free_p5 {5}}
  {input 845 data_ingress_wdb_free_p5 {0-4}}
  {input 415 data_ingress_wdb_read_p4 {5}}
  {input 975 data_ingress_wdb_read_p4 {0-4}}
  {output 1060 ingress_mshr_wdb_grant {}}
  {output 1620 ingress_pipe_stall_req {}}
  {output 1215 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {output 1220 ingress_wdb_rdata {3}}
  {output 1225 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {output 1230 ingress_wdb_rdata {4}}
  {output 1235 ingress_wdb_rdata {2}}
  {output 1250 ingress_wdb_rdata {14 19-22 36-38 51-54 57-58 62-63 68-70}}
  {output 1255 ingress_wdb_rdata {12-13 15 17-18 23 27 31 39 44-47 49-50 55-56 60-61 71}}
  {output 1260 ingress_wdb_rdata {25-26 28-30}}
  {output 1265 ingress_wdb_rdata {33-35}}
  {output 1270 ingress_wdb_rdata {10 65-67}}
  {output 1275 ingress_wdb_rdata {8-9 11 16 24 32 40-43 48 59 64}}
  {input 1285 ingress_wdb_store {}}
  {input 1255 ingress_wdb_store_data {0-7 72-583}}
  {input 1360 ingress_wdb_store_data {8-10 71}}
  {input 1390 ingress_wdb_store_data {11-70}}
  {input 810 mshr_ingress_wdb_free {5}}
  {input 830 mshr_ingress_wdb_free {0 2-3}}
  {input 835 mshr_ingress_wdb_free {1 4}}
  {input 635 mshr_ingress_wdb_read {5}}
  {input 1105 mshr_ingress_wdb_read {0-4}}
  {output 560 wdb_busy {0-31}}
  {output 525 wdb_credit_free_count {0}}
  {output 705 wdb_credit_free_count {1}}
  {output 1285 wdb_ingress_space {}}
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
  {output 1035 access_read_cmd_p4 {87}}
  {output 640 access_way_addr_fill {6}}
  {output 645 access_way_addr_fill {7}}
  {output 650 access_way_addr_fill {0-5}}
  {output 1005 access_way_addr_held {0-7}}
  {output 1015 access_way_addr_p4 {0-7}}
  {output 1020 access_way_addr_p7 {0-7}}
  {output 455 access_way_select {4 9 14 24 29 34 44 49 54 64 69 74}}
  {output 460 access_way_select {23 28 33 38 43 48 53 58 63 68}}
  {output 465 access_way_select {19 39 59 79}}
  {output 495 access_way_select {73 78}}
  {output 510 access_way_select {3 8 13 18}}
  {output 765 access_way_select {16 36 56 76}}
  {output 770 access_way_select {1 6 11 21 26 31 41 46 51 61 66 71}}
  {output 1000 access_way_select {22 62}}
  {output 1005 access_way_select {2 7 12 35 42 47 52 55}}
  {output 1010 access_way_select {37 77}}
  {output 1015 access_way_select {15 25 30 45 50 70 75}}
  {output 1020 access_way_select {27 32 40 67 72}}
  {output 1025 access_way_select {17 57 65}}
  {output 1030 access_way_select {0 5 10 20 60}}
  {output 450 access_way_word_fill {287}}
  {output 455 access_way_word_fill {359 503 575}}
  {output 460 access_way_word_fill {431}}
  {output 465 access_way_word_fill {71 143}}
  {output 485 access_way_word_fill {215}}
  {output 505 access_way_word_fill {67 427}}
  {output 515 access_way_word_fill {571 573}}
  {output 520 access_way_word_fill {281 283 353 572}}
  {output 525 access_way_word_fill {140-141 284-285 425 501 568}}
  {output 530 access_way_word_fill {68-69 137 139 209 280 282 352 429 496 500 569}}
  {output 535 access_way_word_fill {65 136 138 357 424 499}}
  {output 540 access_way_word_fill {355-356 428 498}}
  {output 545 access_way_word_fill {64 66 208 497}}
  {output 550 access_way_word_fill {212 570}}
  {output 555 access_way_word_fill {210 213 426}}
  {output 560 access_way_word_fill {211 354}}
  {output 575 access_way_word_fill {70}}
  {output 590 access_way_word_fill {574}}
  {output 595 access_way_word_fill {286}}
  {output 605 access_way_word_fill {142}}
  {output 610 access_way_word_fill {502}}
  {output 615 access_way_word_fill {358}}
  {output 620 access_way_word_fill {214 430}}
  {output 665 access_way_word_fill {394}}
  {output 675 access_way_word_fill {177 251 265 293 367 378 432 522 545}}
  {output 680 access_way_word_fill {1 7 171 402 450 511 533 541}}
  {output 685 access_way_word_fill {41 47 53 73 77 79 125 149 220 248 253 256 269-270 306 346-347 364 371 386 388 404 406 409-410 418 436 440 453 465 475 483 508 548}}
  {output 690 access_way_word_fill {24 33 60 72 105 132 151 155 181 185 193 197 204 292 361-362 374 382 469 473 504 546 553}}
  {output 695 access_way_word_fill {4 8-9 18 26 46 57 59 76 81 94 101 107 115 123 134 152 162 178 186 203 207 219 221 228 236 267 271 290 294 304 307-308 312 316 335 373 376 380-381 389 393 396 403 405 411 433 437-438 443-444 451 472 489-492 505-506 513 515 523 528 532 535-536 549 554 559-560 562}}
  {output 700 access_way_word_fill {3 5-6 11 14-15 19 37 45 55 61 63 78 80 84 89 109 113 118 121 124 130 144-145 163 172 179-180 182 191 196 205 217 223 226-227 249 266 276 299 305 321 329-330 337 339 348 363 368-370 375 379 383-384 390-391 401 413 415 417 420 435 439 441 454 459 461 467 476 480-482 484 509 516 518 530 537 555 564}}
  {output 705 access_way_word_fill {12 34 40 42 92 129 133 146 183 195 198-199 202 206 224 231 243 246 259 274 288 310-311 315 319 446 470 520 529 534 542 557}}
  {output 710 access_way_word_fill {0 2 10 13 16-17 20-23 25 27-31 35-36 38-39 43-44 48-52 54 58 62 74-75 82-83 85-88 90-91 93 95-98 100 102-104 106 108 110-112 116-117 119-120 122 126-128 131 135 148 150 153-154 156-159 161 164-167 169-170 174-176 184 187-190 192 194 200-201 216 222 225 229-230 232-235 237 239 241-242 244-245 247 250 252 254-255 257-258 260-264 268 272-273 275 277-279 289 291 295-298 300-303 309 313-314 317-318 320 322-328 331-334 336 338 340-345 349-351 360 365-366 372 377 385 387 392 395 397-400 407-408 412 414 416 419 421-423 434 442 445 447-449 452 455-458 463-464 466 471 474 477-479 486 493-495 507 510 512 514 517 519 521 524-527 531 538-540 543-544 547 550-552 556 558 561 563 565-567}}
  {output 715 access_way_word_fill {32 56 99 114 147 160 168 173 218 238 240 460 462 468 485 487-488}}
  {output 1015 access_way_word_held {0-575}}
  {output 1010 data_ingress_wdb_read_p4 {0-4}}
  {output 1565 data_ingress_wdb_read_p4 {5}}
  {output 1110 data_mshr_fill_ready {}}
  {output 1580 data_pipe_stall_req {}}
  {input 370 mshr_data_fill {522}}
  {input 375 mshr_data_fill {520-521 523}}
  {input 430 mshr_data_fill {532}}
  {input 665 mshr_data_fill {40 64 139 152 160 447-448}}
  {input 670 mshr_data_fill {31 82 88 93 95-97 99 103-104 108 111 114 126 142 153 158 161 165 176 182 202 216-217 222-225 231 256 261 279 285 289 314 316-320 368 376 409 415-418 420 422-423 426 428 431 445-446}}
  {input 675 mshr_data_fill {8 18 21 25 28-29 33 35-36 38-39 43-44 46-47 51-52 56-60 62 66 70 75 83 85-87 90-91 98 100 102 106 110 112 116-117 119-120 122 127-128 131 135 146 148-151 156-157 159 166-168 179-181 184 192-193 200 206 209 213-214 218-219 221 226 228-229 234 236 238-239 242 244-248 252 257 259 262-263 265 267 271 274 276-278 290 293-294 296 298 300-304 307-310 312 321 325-328 333-334 340 345 353 355 360 363 365-367 375 380 382 384 387 389-391 394 402 405 407-408 412 424 434 437-439 453-455 459 462 464 466 469 471 473 476-479 483 490-492 495-496 499 502-504 508 510 515 517-519}}
  {input 680 mshr_data_fill {10 20 24 30 37 42 48 50 74 92 129 133 140 145 162 175 186-187 190-191 194 198 208 215 227 230 241 243 258 264 272-273 286-287 291 295 299 406 430 472 481 486 494 509 513}}
  {input 690 mshr_data_fill {11 138 507}}
  {input 695 mshr_data_fill {23 27 45 53 63 69 71 78 80 89 124 136-137 164 171-172 174 183 188 210 250 281 306 315 331 336-338 343 351-352 358-359 383 395 401 414 419 421 440-442 444 461}}
  {input 700 mshr_data_fill {12-14 16-17 19 22 34 54 67 76 81 84 94 107 109 113 115 118 121 123 130 134 144 154-155 178 195 197 199 201 203 205 207 211-212 220 233 251 255 260 270 275 280 283-284 292 297 305 311 313 324 341 344 347-349 357 369 371 379 381 385 388 393 397-399 403-404 411 427 432 436 451-452 457 465 468 470 480 482 488-489 501 506 511-512 516}}
  {input 705 mshr_data_fill {26 65 101 170 266 288 361 364 373 449-450 458 467 475 484 487 514}}
  {input 715 mshr_data_fill {32 72 173 189 329-330 350 429 505}}
  {input 720 mshr_data_fill {41 61 68 77 105 125 132 141 143 147 177 185 196 232 237 240 268 282 339 342 400 413 425 433 443 456 498 500}}
  {input 725 mshr_data_fill {49 55 73 79 163 204 253-254 322-323 332 354 356 372 374 377-378 386 396}}
  {input 730 mshr_data_fill {1-2 5-6 370 410 435 460 463}}
  {input 735 mshr_data_fill {3-4}}
  {input 740 mshr_data_fill {9 15 485 493}}
  {input 745 mshr_data_fill {169 235 249 335 346 392 497}}
  {input 750 mshr_data_fill {269 474}}
  {input 755 mshr_data_fill {7}}
  {input 770 mshr_data_fill {362}}
  {input 775 mshr_data_fill {0}}
  {input 875 mshr_data_fill {524-529 531}}
  {input 895 mshr_data_fill {530}}
  {input 1030 pipe_data_cmd_p3 {26-30}}
  {input 1035 pipe_data_cmd_p3 {1-12}}
  {input 1065 pipe_data_cmd_p3 {86}}
  {input 1085 pipe_data_cmd_p3 {0 84}}
  {input 1090 pipe_data_cmd_p3 {79}}
  {input 1095 pipe_data_cmd_p3 {80-83 85}}
  {input 1130 pipe_data_cmd_p3 {24}}
  {input 1180 pipe_data_cmd_p3 {13}}
  {input 1210 pipe_data_cmd_p3 {15}}
  {input 1345 pipe_data_cmd_p3 {17}}
  {input 1350 pipe_data_cmd_p3 {18-20}}
  {input 1365 pipe_data_cmd_p3 {16}}
  {input 1515 pipe_data_cmd_p3 {32}}
  {input 1530 pipe_data_cmd_p3 {21}}
  {input 1540 pipe_data_cmd_p3 {77}}
  {input 1545 pipe_data_cmd_p3 {14 22-23 87}}
  {input 1550 pipe_data_cmd_p3 {78}}
  {input 1555 pipe_data_cmd_p3 {25 31}}
  {input 1570 pipe_data_cmd_p3 {75-76}}
  {input 1610 pipe_data_cmd_p3 {47-48}}
  {input 1615 pipe_data_cmd_p3 {41-45}}
  {input 1620 pipe_data_cmd_p3 {46}}
  {input 1625 pipe_data_cmd_p3 {39-40}}
  {input 1630 pipe_data_cmd_p3 {33-37}}
  {input 1635 pipe_data_cmd_p3 {38 49-74}}
  {input 995 pipe_stall {}}
  {input 1015 read_access_stage_p6 {12}}
  {input 1020 read_access_stage_p6 {0-11}}
  {input 950 write_access_word_p7 {0-575}}
}
dict set part_port_budgets sfl_data_read {
  {input 945 access_read_cmd_p4 {87}}
  {input 995 access_read_cmd_p4 {77-78}}
  {input 1020 access_read_cmd_p4 {0-30 33-74}}
  {input 1025 access_read_cmd_p4 {32}}
  {input 1030 access_read_cmd_p4 {31}}
  {input 1045 access_read_cmd_p4 {79-86}}
  {input 1070 access_read_cmd_p4 {75-76}}
  {output 935 data_err_event {86}}
  {output 955 data_err_event {0 11-12 85 87}}
  {output 960 data_err_event {28-39 43-84}}
  {output 965 data_err_event {1-4 8-10 13-15}}
  {output 1020 data_err_event {5-7 16-27 40-42 88}}
  {output 1050 data_err_event {89}}
  {output 1135 data_ingress_wdb_free_p5 {0-4}}
  {output 1140 data_ingress_wdb_free_p5 {5}}
  {output 290 data_rsp_push_p5 {10 24 39 70}}
  {output 305 data_rsp_push_p5 {11}}
  {output 310 data_rsp_push_p5 {25 56}}
  {output 315 data_rsp_push_p5 {40 54-55 68 71}}
  {output 320 data_rsp_push_p5 {22 37 53}}
  {output 325 data_rsp_push_p5 {62-63}}
  {output 330 data_rsp_push_p5 {15-16 18 23 27 30-33 38 42 45-48 58 64 69}}
  {output 335 data_rsp_push_p5 {9 12 17 61}}
  {output 340 data_rsp_push_p5 {19 34 65}}
  {output 345 data_rsp_push_p5 {84 86}}
  {output 350 data_rsp_push_p5 {8 13 21 29 35-36 43-44 59-60 66-67}}
  {output 355 data_rsp_push_p5 {14 20 28 98 184 199 312}}
  {output 360 data_rsp_push_p5 {73 99 102-103 136 139 143 145 149 153-155 160 164 168-169 171-173 175 190-191 272-273 284-285 287 297-298 300 302-303 313 318-319}}
  {output 365 data_rsp_push_p5 {1 144 147-148 150 174 189 268-269 281 286 288 299 301 314 317}}
  {output 370 data_rsp_push_p5 {41 76 85 92 97 100 107 140 156-157 170 180 183 188 192 276 279-280 289 292-295}}
  {output 375 data_rsp_push_p5 {26 50-52 77 82 91 105-106 112 121-123 128 137-138 151-152 166-167 177-179 181-182 267 271 296 304 306-307 310-311 320 327}}
  {output 380 data_rsp_push_p5 {72 163 165 176 305 308-309}}
  {output 385 data_rsp_push_p5 {57 80-81 95-96 110-111 113 116 126-127 162}}
  {output 390 data_rsp_push_p5 {49 74 83 87-88 101 114-115 117-119 158-159 270 282-283 315-316 333-334 347-348 359 363 390}}
  {output 395 data_rsp_push_p5 {141-142 146 161 185-187 195-197 241 332 336 338 342-344 346 351-353 357 361 364 366 368 379 382 469 500}}
  {output 400 data_rsp_push_p5 {4 193-194 198 243 256 264-266 274-275 278 330 358 388 391 456 461-462 475-477 484 490-492 506 508}}
  {output 405 data_rsp_push_p5 {75 78-79 89-90 93-94 104 108-109 120 124-125 135 209 224 239 242 246-247 277 290-291 322-324 326 367 384 466-468 481-483 496 498 512}}
  {output 410 data_rsp_push_p5 {0 202 216 218 233 255 321 325 397 410-411 413 425-426 441 443-444 499}}
  {output 415 data_rsp_push_p5 {130-131 133 207-208 221 223 230-231 238 252 393-394 396 406 408-409 421 423 438 452 454 457 478 493 497}}
  {output 420 data_rsp_push_p5 {129 132 134 201 206 210-211 215 222 226-227 236 249 254 329 331 340-341 345 349 355-356 360 362 369-370 373 376-378 380 386-387 389 401-402 415-416 429-432 437 446-447 459 463 488 509}}
  {output 425 data_rsp_push_p5 {203 212 214 225 232 237 240 253 339 354 385 400 405 420 428 439 470-471 473 486 501-503}}
  {output 430 data_rsp_push_p5 {200 213 228-229 244-245 337 365 383 392 398 404 450-451 458 460 472 474 485 487 489 504-505 507}}
  {output 435 data_rsp_push_p5 {2 328 335 371-372 374-375 418-419 442 449 464-465 494 510-511}}
  {output 440 data_rsp_push_p5 {3 217 219 248 263 350 381 412 424 427 440 479-480 495}}
  {output 445 data_rsp_push_p5 {7 204-205 234 250 395 403 407 422 434-436 453 455}}
  {output 450 data_rsp_push_p5 {220 235 251 260}}
  {output 455 data_rsp_push_p5 {257 261 399 414 417 445 448 516-517 519}}
  {output 460 data_rsp_push_p5 {259 433 513 518}}
  {output 465 data_rsp_push_p5 {5 514-515}}
  {output 475 data_rsp_push_p5 {6}}
  {output 480 data_rsp_push_p5 {262}}
  {output 485 data_rsp_push_p5 {258}}
  {output 870 data_rsp_push_p5 {533}}
  {output 950 data_rsp_push_p5 {520-532}}
  {output 1040 data_rsp_push_valid_p5 {}}
  {output 240 data_wbb_data_p5 {74 103}}
  {output 245 data_wbb_data_p5 {88 134}}
  {output 250 data_wbb_data_p5 {89}}
  {output 255 data_wbb_data_p5 {75 86 104 118 120 135}}
  {output 265 data_wbb_data_p5 {73 80 82 94 101-102 106 112 117 119 128 132}}
  {output 270 data_wbb_data_p5 {79 81 87 91 95-97 109 111 122 126-127 129 133}}
  {output 275 data_wbb_data_p5 {76 110 125}}
  {output 280 data_wbb_data_p5 {83-84 98 100 130 148 150}}
  {output 285 data_wbb_data_p5 {72 77 85 93 99 107-108 123-124 131 137 163 236 348 377}}
  {output 290 data_wbb_data_p5 {1 78 92 162 166-167 203 207 209 213 217 224 228 232 237 239 248 254-255 263 349 361-362 364 376}}
  {output 295 data_wbb_data_p5 {105 115 136 141 186-187 200 208 211-212 218-219 233 235 238 241 245-247 253 332-333 336-337 345 350-352 363 365-368 378 381-383}}
  {output 300 data_wbb_data_p5 {90 121 140 144 146 149 155-156 161 164 169-171 176 180 185 191-192 202 204 214-216 220-221 226 229 231 234 242-244 252 256 331 340 343-344 353 356-360 370-371 374-375 384 391}}
  {output 305 data_wbb_data_p5 {113-114 116 174 190 201 227 230 240 259 335 369 372-373 397-398 411 428 454}}
  {output 310 data_wbb_data_p5 {4 145 159-160 175 177-179 181-183 334 346-347 379-380 396 400 412 548}}
  {output 315 data_wbb_data_p5 {138 147 151-152 165 205-206 210 222-223 225 249-251 260-261 305-306 310-311 402 406-408 410 415-417 421 423 425 427 430 432 443 446 520 533 540 564}}
  {output 320 data_wbb_data_p5 {139 142-143 153-154 157-158 168 172-173 184 188-189 199 257-258 262 294-295 307 320 328-330 338-339 341-342 354-355 394 422 431 448 452 455 460 525-526 531-532 539 541 546-547 554-556 562 570 572}}
  {output 325 data_wbb_data_p5 {0 265-266 273 279-280 282 288 290 297 303 319 385-390 461 464-465 473-475 477 489-490 505 507-508 516 530 545 560 563 576}}
  {output 330 data_wbb_data_p5 {193-198 270-272 275 285 287 291 293 300 302 316 457-458 470 472 485 487 501-502 518 521 523 527 542 552 557 561 565 573}}
  {output 335 data_wbb_data_p5 {267 274 276 278 286 289 296 304 313 317-318 393 395 403-405 409 413 418-420 424 426 433-435 437 439-442 444 449-451 453 466 469 479-480 484 493-496 510-511 534-535 537 550 566-567}}
  {output 340 data_wbb_data_p5 {3 264 277 281 292 301 308-309 312 327 392 401 414 429 436 445 447 456 459 462 468 482-483 492 503 506 513-515 519 522 524 536 538 549 551 553 558 568-569 571}}
  {output 345 data_wbb_data_p5 {2 283 399 438 476 504 528-529 543-544 559 574-575}}
  {output 350 data_wbb_data_p5 {7 268-269 298 314 463 467 471 478 486 488 491 497-500 517}}
  {output 355 data_wbb_data_p5 {5 284 299 315 321 324-325 481 512 580-581 583}}
  {output 360 data_wbb_data_p5 {6 323 509 577-579 582}}
  {output 370 data_wbb_data_p5 {326}}
  {output 375 data_wbb_data_p5 {322}}
  {output 615 data_wbb_data_p5 {8-71}}
  {output 950 data_wbb_data_p5 {584-588}}
  {output 1045 data_wbb_data_p5 {589}}
  {input 485 group_read_word_p5 {240 816 1392 1968}}
  {input 490 group_read_word_p5 {83 450 454 659 1026 1030 1235 1602 1606 1811 2178 2182}}
  {input 495 group_read_word_p5 {234 239 471 810 815 1047 1386 1623 1962 1967 2199}}
  {input 500 group_read_word_p5 {241 817 1391 1393 1969}}
  {input 505 group_read_word_p5 {95 455 481 671 848 1031 1057 1247 1424 1607 1617 1633 1823 2000 2183 2193 2209}}
  {input 510 group_read_word_p5 {96-97 236-237 272 451 458-460 466-467 470 501 670 672-673 808 812-814 1027 1034-1036 1042-1043 1046 1077 1245-1246 1248-1249 1388-1390 1603 1610-1612 1618-1619 1622 1653 1821 1824-1825 1964-1966 2179 2186-2188 2194-2195 2198 2229}}
  {input 515 group_read_word_p5 {123 128 232 238 251 284 448-449 452-453 456-457 699 704 827 831 860 1024-1025 1028-1029 1032-1033 1275 1280 1384 1402-1403 1407 1436 1600-1601 1604-1605 1608-1609 1851 1856 1960 1978-1979 1983 2012 2176-2177 2180-2181 2184-2185}}
  {input 520 group_read_word_p5 {77 91-92 140 219 230 242 255 436-437 468-469 472 653 667-669 716 795 806 818 854 1012-1013 1044-1045 1048 1229 1243-1244 1292 1371 1394 1430 1588-1589 1805 1819-1820 1868 1947 1970 2006 2164-2165 2213 2227}}
  {input 525 group_read_word_p5 {90 93-94 125-126 129 133 135 217 220 225 263-264 266 269 271 278 439 441 446 465 482 484-485 487 499 502 666 701-702 709 711 793 796 801 839-840 842 845 847 1015 1017 1022 1041 1058 1060-1061 1063 1075 1078 1242 1286 1369 1416 1418 1421 1423 1426 1591 1613 1634 1636-1637 1639-1640 1651 1654 1818 1822 1857 1862 1945 1991-1992 1994 1997 1999 2002 2167 2189 2210 2212 2215-2216 2230}}
  {input 530 group_read_word_p5 {75 84-87 249-250 252 258-259 270 440 445 462-464 492-495 498 651 660-663 678 821 825-826 828 834-835 846 861 1016 1021 1038-1040 1068-1071 1074 1236-1239 1252-1254 1284 1370 1401 1404 1415 1437 1592 1595-1596 1599 1614-1616 1643-1647 1650 1812-1815 1828-1829 1849 1860 1946 1977 1980-1981 2013 2168 2171-2172 2175 2190-2192 2219-2223 2226}}
  {input 535 group_read_word_p5 {76 98 107 112 121 124 130 175 245 253 274 277 279 282 285-286 442 473 491 652 674 679 683 688 697 700 706 751 829 850 853 855 858 862 1018 1049 1054 1056 1059 1067 1255 1259 1264 1273 1276 1327 1383 1397 1405 1422 1438 1625 1630 1635 1638 1804 1835 1840 1852 1903 1959 1973 1998 2005 2014 2197 2200-2202 2206-2207 2211 2214}}
  {input 540 group_read_word_p5 {79 106 109 159 188 190 196-197 221 228 260-261 265 268 276 281 283 474-480 483 486 560 655 682 685 735 764 766 772-775 794 797 804 824 836-838 841 844 852 857 859 1037 1050-1053 1055 1062 1064 1136 1228 1231 1258 1261 1277-1278 1311 1372-1373 1377 1380 1382 1400 1406 1410-1414 1417 1420 1429 1433 1435 1551 1620-1621 1624 1626-1629 1631 1807 1834 1837 1853-1854 1861 1863 1887 1948-1949 1953 1956 1958 1976 1982 1985-1990 1993 1996 2009 2011 2127 2196 2203-2205}}
  {input 545 group_read_word_p5 {101 110 122 134 136 141 143 154 169 185 187 189 198-199 202-203 205 218 223 233 243-244 246-248 257 262 287 433 461 488 656 658 677 686 698 705 710 712 717 719 730 745 761 763 765 778-779 781 799 809 819-820 822-823 833 863 1009 1232 1234 1269 1271 1274 1281 1285 1287 1317 1353 1375 1385 1395-1396 1398-1399 1409 1439 1585 1593 1598 1642 1830-1831 1845 1847 1850 1893 1904 1929 1951 1961 1971-1972 1974-1975 2015 2161 2169 2174 2218}}
  {input 550 group_read_word_p5 {78 100 102-103 127 132 142 152 164 166 168 171-172 178-179 181-182 192 208 231 395 397-398 411 432 443-444 447 497 503 654 676 703 708 718 728 740 742 744 747-748 754-755 757-758 768 784 803 807 830 971 973-974 987 1008 1019-1020 1023 1073 1079 1227 1260 1279 1291 1304 1315 1328 1344 1356 1363 1427 1434 1597 1632 1803 1826 1836 1855 1867 1880 1891 1920 1932 1939 2003 2010 2170 2173 2208}}
  {input 555 group_read_word_p5 {99 111 131 148 170 173 207 213-214 222 224 226-227 254 267 273 280 298 338 409 413-414 422 489 496 665 675 687 707 724 746 749 783 789-790 798 800 802 843 849 856 874 914 985 989-990 998 1065 1072 1241 1250 1282 1302 1325 1350-1351 1368 1376 1378-1379 1419 1425 1431-1432 1452 1567 1570 1586 1594 1808 1858 1878 1901 1926-1927 1944 1952 1954-1955 1995 2001 2007-2008 2028 2143 2146 2162}}
  {input 560 group_read_word_p5 {80 82 88 104 113 145 176 180 184 191 194 200 399 419-420 430 435 490 527 548 552 554 559 649 689 715 721 752 756 760 767 770 776 832 975 995-996 1006 1011 1066 1103 1124 1128 1130 1135 1225-1226 1257 1288 1293 1297 1336 1339-1342 1348-1349 1352 1357 1408 1428 1708 1710 1712 1802 1810 1816 1832-1833 1864 1869 1873 1912 1915-1918 1924-1925 1928 1933 1984 2004 2284 2286 2288}}
  {input 565 group_read_word_p5 {32 108 117 119 138-139 165 174 193 201 235 256 275 293-294 324 327 331-332 373 383 393-394 410 438 517 524 529 532 535 538-539 543 549 608 648 657 684 693 695 714 741 750 753 769 777 792 811 851 869-870 900 903 907-908 949 959 969-970 986 1010 1014 1093 1100 1105 1108 1111 1114-1115 1119 1125 1184 1224 1233 1262 1295 1306 1316 1321 1337 1354-1355 1387 1546 1548 1556 1558-1559 1562 1568 1666 1685-1686 1688 1693 1696 1698 1702 1707 1709 1725 1760 1838-1839 1870-1871 1876 1882 1892 1894 1897 1906 1913 1930-1931 1963 2122 2124 2132 2134-2135 2138-2139 2144 2242 2261-2262 2264 2269 2272 2274 2278 2283 2285 2301}}
  {input 570 group_read_word_p5 {120 147 150-151 158 163 167 177 204 210-211 216 304 308 310-311 313 319 326 339 354 357 372 382 389 391 403 415 417 425 428-429 434 500 510 516 519 523 528 530 561 567 696 723 726-727 734 739 743 780 786-787 880 884 886-887 889 895 902 915 930 933 948 950 958 965 967 979 991 993 1001 1004-1005 1076 1086 1092 1095 1099 1104 1106 1137 1143 1230 1263 1294 1300 1303 1310 1314 1318 1320 1323-1324 1330-1331 1333-1334 1360 1362 1381 1453-1454 1457 1466 1468-1469 1475 1477 1532 1539-1540 1547 1549-1550 1560 1563 1565-1566 1569 1574 1584 1587 1649 1655 1660 1663 1689 1705 1714 1717 1806 1875 1879 1886 1890 1896 1898-1900 1907 1909-1910 1936 1938 1941-1942 1957 2029-2030 2033 2042 2044-2045 2051 2053 2108 2115-2116 2123 2125-2126 2136 2141-2142 2145 2150 2160 2163 2225 2231 2236 2239 2265 2279 2281 2290 2293}}
  {input 575 group_read_word_p5 {20 73 89 105 114-115 137 144 195 209 300 303 312 340 343-344 346 350 371 374 376 378 390 400-402 418 423 504 507 546 564 596 680-681 691 694 713 720 771 785 876 879 888 916 919-920 922 926 947 952 954 966 976-978 994 999 1080 1083 1122 1140 1172 1251 1256 1265 1270 1283 1299 1308 1313 1322 1332 1359 1365-1366 1374 1440 1448 1450-1451 1470 1473 1492 1494 1510 1552 1554 1557 1561 1564 1572 1641 1648 1667 1670 1697 1703-1704 1726 1748 1800-1801 1817 1827 1841-1842 1859 1884 1889 1908 1935 1950 2016 2024 2026-2027 2046 2049 2060 2066 2068 2070 2086 2128 2130 2133 2137 2140 2147-2148 2217 2224 2243 2246 2273 2280 2302}}
  {input 580 group_read_word_p5 {40 72 74 157 183 299 306 328 337 349 356 359-360 370 377 506 531 536 544 550 556 558 566 570 575 616 650 664 733 759 875 882-883 899 904 913 925 932 935-936 940 946 953 956 982 1082 1107 1109 1112 1120 1126 1132 1134 1146 1149 1151 1192 1240 1290 1305 1312 1329 1343 1346 1441 1444 1459 1461 1474 1483-1484 1490 1522 1529 1545 1571 1582 1679 1684 1700-1701 1706 1711 1723 1768 1809 1866 1881 1888 1902 1905 1919 1922 2017 2020-2021 2035 2037 2050 2059 2088 2098 2105 2121 2158 2166 2255 2258 2260 2276-2277 2282 2287 2294 2299}}
  {input 585 group_read_word_p5 {17 54 81 155 215 229 302 307 318 323 336 353 364-365 367 375 380 386 388 396 404 406-407 416 514 533-534 541 551 555 557 563 573 593 630 692 731 791 805 878 881 894 912 929 941 943 951 962-964 972 980 983 992 1090 1110 1117 1127 1131 1133 1139 1169 1206 1268 1326 1345 1445-1446 1462 1467 1476 1479 1493 1498 1502 1512 1516 1524-1526 1534-1535 1538 1541 1555 1579 1590 1669 1676 1681-1682 1687 1690-1691 1695 1719 1745 1782 1921 2022 2036 2038 2041 2043 2052 2054-2055 2067 2069 2074 2078 2092 2100-2102 2106 2110-2111 2114 2117-2119 2131 2153 2155 2245 2252 2257 2263 2266-2267 2271 2295}}
  {input 590 group_read_word_p5 {18-19 21-22 24 57 118 161-162 186 301 305 314 316-317 325 342 368 379 381 385 387 408 508 511 525 537 540 545 547 553 562 565 594-595 597-598 600 633 737-738 762 872 877 890 892-893 897 901 918 934 944 955 957 961 984 1084 1087 1091 1101 1113 1116 1121 1123 1129 1138 1141 1170 1173-1174 1176 1209 1266 1272 1289 1296 1319 1347 1455-1456 1460 1463 1465 1471 1478 1491 1496 1506 1509 1520 1523 1530-1531 1533 1536-1537 1542-1543 1553 1577 1580-1581 1652 1662 1668 1671 1675 1680 1694 1713 1718 1746 1749-1750 1752 1785 1846 1848 1865 1872 1885 1895 1923 2031-2032 2039-2040 2047 2071-2072 2082 2085 2096 2099 2104 2107 2109 2112-2113 2129 2156-2157 2228 2238 2244 2247 2251 2256 2270 2289}}
  {input 595 group_read_word_p5 {34 38 146 153 156 160 288 295-297 309 321 330 333 335 348 358 392 405 412 512 515 518 521 574 610 614 690 722 729 732 736 864 871 873 885 906 909 911 924 968 981 988 1088 1094 1097 1142 1147 1150 1186 1190 1267 1309 1361 1442 1458 1464 1480 1489 1495 1511 1528 1575 1656 1659 1678 1683 1716 1762 1766 1843 1883 1937 2018 2034 2056 2065 2151 2232 2234-2235 2254 2259 2292 2298}}
  {input 600 group_read_word_p5 {16 29 35 39 53 149 212 289 292 322 334 355 426 520 522 569 571 592 601 605 611 615 629 725 788 865 868 891 898 910 931 1002-1003 1096 1098 1145 1168 1171 1177 1187 1191 1205 1307 1335 1367 1486 1499 1501 1505 1508 1658 1720 1722 1727 1744 1747 1753 1763 1767 1781 1911 2062 2064 2075 2077 2081 2084 2087 2296 2303}}
  {input 605 group_read_word_p5 {25 43 46 58 68 70 116 315 341 351 384 427 513 572 619 622 634 644 646 917 927 960 1089 1102 1148 1183 1195 1198 1210 1220 1222 1338 1488 1517 1519 1527 1657 1677 1715 1759 1771 1774 1786 1796 1798 1844 1914 1943 2093 2095 2103 2233 2253 2291}}
  {input 610 group_read_word_p5 {1 8-9 15 26 64 290 361 369 526 542 577 584 591 602 640 866 937 945 1118 1153 1160 1167 1216 1485 1513 1544 1673 1692 1699 1729 1736-1737 1743 1792 2061 2089 2120 2249 2268 2275}}
  {input 615 group_read_word_p5 {33 37 55 206 352 607 609 612-613 623 631 782 923 928 1181 1185 1188-1189 1199 1207 1298 1447 1449 1472 1482 1487 1500 1664 1672 1674 1757 1761 1765 1783 1874 2023 2025 2048 2058 2063 2076 2083 2240 2248 2250 2297}}
  {input 620 group_read_word_p5 {13 27-28 31 41-42 45 47 69 347 505 568 589 603-604 617-618 621 635 645 1081 1144 1179-1180 1193-1194 1197 1221 1301 1364 1481 1507 1578 1583 1665 1721 1755-1756 1769-1770 1773 1775 1797 1877 1940 2057 2079 2154 2159 2241 2300}}
  {input 625 group_read_word_p5 {2-3 23 44 59 578-579 585 599 620 1154-1155 1161 1175 1503 1515 1573 1724 1730-1731 1751 1764 2091 2149}}
  {input 630 group_read_word_p5 {5-7 12 14 30 36 49 51-52 67 424 581-583 588 590 606 625 627-628 643 905 1000 1157-1159 1164 1178 1182 1201 1203-1204 1219 1497 1518 1521 1733-1735 1740 1754 1758 1777 1779-1780 1795 2073 2094 2097}}
  {input 635 group_read_word_p5 {0 11 320 329 509 576 587 896 1085 1163 1211 1358 1504 1739 1787 1934 2080}}
  {input 640 group_read_word_p5 {10 63 363 431 586 639 939 1007 1162 1165 1196 1738 1741 1772}}
  {input 645 group_read_word_p5 {48 56 60 66 345 421 624 632 636 642 921 997 1200 1208 1776 1784 1789 2152}}
  {input 650 group_read_word_p5 {4 50 61-62 65 291 366 580 626 637-638 641 867 942 1156 1166 1202 1213-1214 1217 1514 1576 1732 1742 1778 1790 1793 2090 2237}}
  {input 655 group_read_word_p5 {1152 1661 1728}}
  {input 660 group_read_word_p5 {1215 1218 1791 1794}}
  {input 665 group_read_word_p5 {362 938 1212 1223 1443 1788 1799 2019}}
  {input 680 group_read_word_p5 {71}}
  {input 685 group_read_word_p5 {647}}
  {input 705 ingress_wdb_rdata {8-9 16 24 32 40-43 48 59 64}}
  {input 710 ingress_wdb_rdata {10-11 65-67}}
  {input 715 ingress_wdb_rdata {33-34}}
  {input 720 ingress_wdb_rdata {25 28-29 35}}
  {input 725 ingress_wdb_rdata {13 15 17 23 26-27 30-31 39 44-47 49 55-56 60 71}}
  {input 730 ingress_wdb_rdata {12 14 18-22 36-38 50-54 57-58 61-63 68-70}}
  {input 745 ingress_wdb_rdata {2}}
  {input 750 ingress_wdb_rdata {4}}
  {input 755 ingress_wdb_rdata {0-1 5-7 72 75-79 83 85 87-88 90-93 95-99 101 105 107-111 114 116-117 119 122-127 131-134 138-140 142-143 145-147 149 151-162 164-173 175-178 181-185 188-189 192-198 200-201 203-225 227-228 230-235 237-240 242-244 248-258 260-264 266-278 280 282-289 291-292 296-305 307-309 313-326 328-347 349-351 353-367 369-376 378-395 399 401 403-406 408-410 413 415-427 429-431 433-434 436-438 440-444 446-453 455-458 461-462 466-477 479-496 498-515 517-518 521-526 528-539 541-542 545-547 549-558 560-564 566-577 580-583}}
  {input 760 ingress_wdb_rdata {3}}
  {input 765 ingress_wdb_rdata {73-74 80-82 84 86 89 94 100 102-104 106 112-113 115 118 120-121 128-130 135-137 141 144 148 150 163 174 179-180 186-187 190-191 199 202 226 229 236 241 245-247 259 265 279 281 290 293-295 306 310-312 327 348 352 368 377 396-398 400 402 407 411-412 414 428 432 435 439 445 454 459-460 463-465 478 497 516 519-520 527 540 543-544 548 559 565 578-579}}
  {input 995 pipe_stall {}}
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
  {output 1130 read_write_line_p6 {9 83 113 122 125 182 186 202 241 361 393 403}}
  {output 1135 read_write_line_p6 {73 75 91 93 114 128 138-139 141-142 148 154-155 167 187 194-195 200-201 219 230 233 242-243 247 256 265 290 293 297 313 316-319 327 331 347 374-375 381 383 387 392 399 408 423 426 434-436 438 440 442 445-446 449 467 513}}
  {output 1140 read_write_line_p6 {82 87 118 126 156 158 160-161 189 191 251 298 306-307 309 333 384 448}}
  {output 1145 read_write_line_p6 {353}}
  {output 1155 read_write_line_p6 {12 15 37 40 47 61 66 68 74 76 79 84 94 98-99 101-102 105-106 132 136-137 140 143-144 146-147 150 152 162-163 165 169 171 176 193 204-206 218 226-229 235 249-250 254-255 257 264 266 273 275-276 308 321-322 328 335 339 342 346 352 354-355 357 360 369 379 386 395 404 406 410 414 421-422 433 439 452 482-483}}
  {output 1160 read_write_line_p6 {8 13 16 19 23 26-31 38-39 41 45 52 54 59 63 69-71 77 80-81 88-90 92 95-97 100 103-104 109-112 115-116 119-120 123 127 130 133-135 149 151 153 157 159 164 166 168 170 172-175 180 184 188 190 192 196-199 203 208-217 220 222 224-225 231 234 236-240 248 252-253 258-262 267-272 274 277-279 281-282 284-287 291-292 294-296 299-305 310-312 315 320 323-326 329-330 332 334 336-338 340-341 343-345 348-351 356 358-359 362-367 370-372 378 380 382 385 388-391 394 396-398 400-402 405 407 409 411-413 415 417 419-420 424-425 427-431 441 443-444 447 450-451 453-456 475 489-490 492-493 495 500 515 519}}
  {output 1165 read_write_line_p6 {21 25 36 107-108 124 221 223 232 263 280 283 288-289 368 416 432 469 477 494 506 510}}
  {output 1170 read_write_line_p6 {33}}
  {output 1175 read_write_line_p6 {10 17}}
  {output 1180 read_write_line_p6 {14 20 22 24 32 35 43 46 49-51 55 58 60 62 65 67 457-458 460 462 465 468 476 484 486-488 491 496-497 501 514 518}}
  {output 1185 read_write_line_p6 {11 18 34 42 44 48 56 459 461 463-464 466 470-473 478-479 485 498-499 502-503 505 507-509 511}}
  {output 1190 read_write_line_p6 {64 480-481 504 512}}
  {output 1035 read_write_valid_p6 {}}
}
dict set part_port_budgets sfl_data_way_group {
  {input 1335 access_group_addr_fill {0-5 7}}
  {input 1345 access_group_addr_fill {6}}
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
  {input 1210 access_group_select {1 6 11}}
  {input 1215 access_group_select {16}}
  {input 1520 access_group_select {3 8 13 18-19}}
  {input 1525 access_group_select {4 9 14}}
  {input 1265 access_group_word_fill {147 168}}
  {input 1270 access_group_word_fill {0 23 27 31-32 35-36 43 49 56 82-83 86 88 90-91 93 95-99 103-104 106 108 111 114 122 126-127 150 156 158 160-161 166 169 173-174 184 189-190 201 216 218 232-233 238-242 245 247 255 261-262 277 289 291 295 300 302-303 309 313 317-318 336 338 340-344 377 387 397 400 408 422 445 449 455-458 460 462-464 466 468 471 474 478 485-488 493 525-526 539 552 563 565-566}}
  {input 1275 access_group_word_fill {2 10 12-13 16-17 20-22 25 28-30 34 38-40 42 44 48 50-52 54 58 62 74-75 85 87 92 100 102 110 112 116-117 119-120 128-129 131 133 135 148 153-154 157 159 164-165 167 170 175-176 183 187-188 192 194-195 198-200 202 206 222 224-225 229-231 234-235 237 243-244 246 250 252 254 257-260 263-264 268 272-275 278-279 288 296-298 301 310-311 314-315 319-320 322-328 331-334 345 349-351 360 365-366 372 385 392 395 398-399 407 412 414 416 419 421 423 434 442 446-448 452 470 477 479 494-495 507 510 512 514 517 519-521 524 527 529 531 534 538 540 542-544 547 550-551 556-558 561 567}}
  {input 1280 access_group_word_fill {3 37 45 61 63 144 146 172 180 191 305 330 369 435 441 454 459 461 480 509 555}}
  {input 1285 access_group_word_fill {4-6 8-9 11 14-15 19 26 46 55 59 76 78 80-81 84 89 94 101 107 109 113 115 118 121 123-124 130 134 145 152 162-163 178-179 182 186 196 203 205 207 217 219 221 223 226-228 236 249 266-267 271 276 290 294 299 304 307-308 316 321 329 335 337 339 348 363 368 370 373 375-376 379-381 383-384 389-391 393 401 403 405 411 413 415 417 420 433 437-439 443-444 451 467 472 476 481-482 484 489 491-492 505-506 513 515-516 518 528 530 536-537 549 554 559-560 564}}
  {input 1290 access_group_word_fill {18 57 181 312 361-362 396 469 490 523 532 535 553 562}}
  {input 1295 access_group_word_fill {24 33 41 53 60 72-73 77 79 105 125 132 149 151 155 185 193 197 204 220 248 253 256 269 292 306 346 371 374 382 386 404 409 440 453 465 473 483 504 546 548}}
  {input 1300 access_group_word_fill {47 171 270 347 364 388 402 406 410 418 436 450 475 508 511}}
  {input 1305 access_group_word_fill {1 7 177 378 432 533 541 545}}
  {input 1310 access_group_word_fill {251 265 293 367 522}}
  {input 1320 access_group_word_fill {394}}
  {input 1360 access_group_word_fill {214 430}}
  {input 1365 access_group_word_fill {358}}
  {input 1370 access_group_word_fill {502}}
  {input 1375 access_group_word_fill {142}}
  {input 1385 access_group_word_fill {286}}
  {input 1395 access_group_word_fill {574}}
  {input 1405 access_group_word_fill {70}}
  {input 1420 access_group_word_fill {211 354}}
  {input 1425 access_group_word_fill {210 213 426}}
  {input 1430 access_group_word_fill {212 570}}
  {input 1435 access_group_word_fill {64 66 208 497}}
  {input 1440 access_group_word_fill {355 428 498}}
  {input 1445 access_group_word_fill {65 136 138 356-357 424}}
  {input 1450 access_group_word_fill {68-69 137 139 209 280 282 352 429 499 569}}
  {input 1455 access_group_word_fill {140-141 284-285 425 496 500-501 568}}
  {input 1460 access_group_word_fill {281 283 353 572}}
  {input 1465 access_group_word_fill {573}}
  {input 1470 access_group_word_fill {571}}
  {input 1475 access_group_word_fill {67 427}}
  {input 1495 access_group_word_fill {215}}
  {input 1520 access_group_word_fill {71 143 431}}
  {input 1525 access_group_word_fill {503 575}}
  {input 1530 access_group_word_fill {287 359}}
  {input 965 access_group_word_held {0-575}}
  {output 1320 group_read_word_p5 {71}}
  {output 1330 group_read_word_p5 {62 291 362}}
  {output 1335 group_read_word_p5 {4 48 50 56 60-61 65}}
  {output 1340 group_read_word_p5 {10 63 66}}
  {output 1345 group_read_word_p5 {0 11}}
  {output 1350 group_read_word_p5 {5-7 12 14 30 49 51-52 67 366 424 509}}
  {output 1355 group_read_word_p5 {2-3 44 345 421}}
  {output 1360 group_read_word_p5 {13 23 28 41-42 45 59 69 363 431}}
  {output 1365 group_read_word_p5 {27 37 47 55 206 320 329 352}}
  {output 1370 group_read_word_p5 {1 9 15 26 33 36 64 361 369}}
  {output 1375 group_read_word_p5 {8 31 46 68 351 505 572}}
  {output 1380 group_read_word_p5 {16 25 29 35 39 43 53 58 70 149 212 334 347 355 426 513 522 568-569}}
  {output 1385 group_read_word_p5 {34 38 146 295 297 330 333 335 348 512 520 526}}
  {output 1390 group_read_word_p5 {19 57 290 368 385 392 521 540 542 547}}
  {output 1395 group_read_word_p5 {17-18 21-22 24 54 116 186 315 336 341 353 365 367 375 379 381 384 525 563}}
  {output 1400 group_read_word_p5 {40 155 160 183 215 289 292 307 309 322 328 349 356 359-360 364 370 377 386 427 506 571 575}}
  {output 1405 group_read_word_p5 {20 114-115 137 153 156-157 161 209 288 296 299 303 306 312 337 340 342-343 376 400-402 405 412 423 504 507 515 518 531 545 564 566 570 574}}
  {output 1410 group_read_word_p5 {118 120 144 147 151 158 162 167 195 210 301 304 308 311 314 316-319 321 323 325-326 339 344 346 350 354 357-358 371-372 374 378 380 387-391 403 408 417 428-429 500 508 510-511 516 519 523 528 530 537 551 553 561-562 565}}
  {output 1415 group_read_word_p5 {32 81 138 174 177 193 229 235 294 302 305 310 313 324 327 331-332 373 382-383 393 396 404 407 410 416 425 514 517 524 529 532-536 538-539 541 543 555 557 567}}
  {output 1420 group_read_word_p5 {72-74 88 104-105 180 184 191 194 200 256 293 394 406 419-420 430 438 527 544 546 548-550 552 554 556 558-559 573}}
  {output 1425 group_read_word_p5 {89 99 111 113 131 145 148 170 207 214 216 222 224 226 267 298 300 338 409 413-415 418 422 435 489 496}}
  {output 1430 group_read_word_p5 {78 127 142 150 152 163 166 168 171-173 179 181-182 192 204 208 211 213 227 273 275 280 395 397-398 432 434 497 503}}
  {output 1435 group_read_word_p5 {80 82 108 110 117 119 122 139 141 143 154 164-165 169 176 178 185 187 189 201-203 233 243-244 246 287 411 433 490}}
  {output 1440 group_read_word_p5 {79 106 109 136 159 188 190 196-199 205 221 223 228 247-248 257 260-262 265 268 276 281 283 399 560}}
  {output 1445 group_read_word_p5 {76 98 107 112 130 175 254 277 279 286 473-480 483 486}}
  {output 1450 group_read_word_p5 {75 84-87 100-103 121 124 132 218 231 245 249 252-253 258-259 270 282 285 440 442-445 462-464 491-495 498}}
  {output 1455 group_read_word_p5 {90 129 133-135 217 220 225 263-264 266 269 271 439 441 446-447 488 502}}
  {output 1460 group_read_word_p5 {91-92 125-126 140 219 230 242 274 278 436-437 461 468-469 472 482 484-485 487 499}}
  {output 1465 group_read_word_p5 {77 123 128 250 255 284 452 456-457}}
  {output 1470 group_read_word_p5 {93-94 96-97 232 236-238 251 448-449 453 458-460 466-467 470 501}}
  {output 1475 group_read_word_p5 {95 272 451 455 465}}
  {output 1480 group_read_word_p5 {481}}
  {output 1485 group_read_word_p5 {234 239 241 471}}
  {output 1490 group_read_word_p5 {83 450 454}}
  {output 1500 group_read_word_p5 {240}}
  {input 995 pipe_stall {}}
  {input 950 write_group_word_p7 {0-575}}
}
dict set part_port_budgets sfl_data_write {
  {input 790 read_write_line_p6 {480-481 512}}
  {input 795 read_write_line_p6 {18 42 44 48 56 64 459 463 466 471-473 478-479 485 502 504-505 508-509 511}}
  {input 800 read_write_line_p6 {11 14 20 22 24 32 34-35 43 46 50-51 55 58 60 62 65 67 457-458 460-462 464-465 468 470 476 484 486-488 491 496-499 501 503 507 514 518}}
  {input 805 read_write_line_p6 {10 17 49}}
  {input 815 read_write_line_p6 {21 25 33 36 223 263 289 432 469 494 506 510}}
  {input 820 read_write_line_p6 {8 16 19 23 26-31 38-39 41 45 52 59 63 69-71 80-81 88-90 92 95-97 100 104 107-112 116 119-120 123-124 127 133-135 149 157 159 164 166 168 170 172-175 180 184 188 190 192 197-199 203 208-211 213-217 220-222 224-225 231-232 234 236-240 248 252-253 258-259 261-262 267 270 272 274 277-288 292 294-296 299-305 310-312 315 320 323 326 330 332 334 336 338 340-341 343-345 349 351 356 358-359 362-368 370-372 382 389-391 394 398 400-402 405 409 411-413 416-417 419-420 424 427-431 441 443-444 447 453-456 475 477 490 492-493 495 500 515 519}}
  {input 825 read_write_line_p6 {12-13 15 37 40 47 54 61 66 68 74 76-77 79 84 94 98-99 101-103 105-106 115 130 132 136-137 140 143-144 146-147 150-153 162-163 165 169 171 176 193 196 204-206 212 218 226-229 235 249-250 254-255 257 260 264 266 268-269 271 273 275-276 291 308 321-322 324-325 328-329 335 337 339 342 346 348 350 352 354-355 357 360 369 378-380 385-386 388 395-397 404 406-407 410 414-415 421-422 425 433 439 450-452 482-483 489}}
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
  {output 1035 axi_mshr_accept_tag {5}}
  {output 1045 axi_mshr_accept_tag {4}}
  {output 1055 axi_mshr_accept_tag {2-3}}
  {output 1065 axi_mshr_accept_tag {0-1}}
  {output 1000 axi_mshr_accept_valid {}}
  {output 810 axi_mshr_read_req_ready {}}
  {output 810 axi_mshr_read_rsp {9-121 123-203 212-214 217-218 220-222 224-225 227-230 232-233 235-236 239-254 264-265 269-274 276-280 282-283 285-288 290-291 293-294 297-298 300-301 305 310-311 314-320 323-326 329-330 332-343 347-348 352-354 356-357 360-362 365 370-371 374-375 377-381 384-390 392-394 399-400 403-407 412 415-417 419-422 424-427 430-435 438-440 443-445 448 451-454 456 459-473 476-477 484 486-488 491-493 496 501-504 507-517}}
  {output 815 axi_mshr_read_rsp {1-8 204-211 215-216 219 223 226 231 234 237-238 255-263 266-268 275 281 284 289 292 295-296 299 302-304 306-309 312-313 321-322 327-328 331 344-346 349-351 355 358-359 363-364 366-369 372-373 382-383 391 395-398 401-402 410-411 413-414 428-429 436-437 441-442 446-447 449-450 455 457-458 474-475 478-483 489-490 497-500 506 518-519}}
  {output 820 axi_mshr_read_rsp {376 408-409 418 423 485 494-495 505}}
  {output 840 axi_mshr_read_rsp {122 520}}
  {output 850 axi_mshr_read_rsp {0}}
  {output 1320 axi_mshr_read_rsp {526}}
  {output 1360 axi_mshr_read_rsp {525}}
  {output 1370 axi_mshr_read_rsp {523}}
  {output 1385 axi_mshr_read_rsp {521}}
  {output 1390 axi_mshr_read_rsp {524}}
  {output 1395 axi_mshr_read_rsp {522}}
  {output 1390 axi_mshr_read_rsp_valid {}}
  {input 560 axi_rdata {0-511}}
  {output 900 axi_read_err_event {44-83}}
  {output 920 axi_read_err_event {86}}
  {output 930 axi_read_err_event {43 84}}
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
  {input 1155 mshr_axi_read_req {0-8 10-16 18-19 21-24 26-29 31-40}}
  {input 1160 mshr_axi_read_req {41-42 44-46}}
  {input 1165 mshr_axi_read_req {9 17 20 25 30 43 47}}
  {input 885 mshr_axi_read_req_valid {}}
  {input 1555 mshr_axi_read_rsp_ready {}}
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
  {output 795 axi_wbb_write_req_ready {}}
  {output 1025 axi_wbb_write_rsp {0}}
  {output 1220 axi_wbb_write_rsp {2 4}}
  {output 1225 axi_wbb_write_rsp {3}}
  {output 1230 axi_wbb_write_rsp {5}}
  {output 1235 axi_wbb_write_rsp {6}}
  {output 1255 axi_wbb_write_rsp {1}}
  {output 1220 axi_wbb_write_rsp_valid {}}
  {output 560 axi_wdata {0-511}}
  {output 560 axi_wlast {}}
  {input 560 axi_wready {}}
  {output 910 axi_write_err_event {45-83}}
  {output 930 axi_write_err_event {85}}
  {output 935 axi_write_err_event {8-9}}
  {output 940 axi_write_err_event {43-44 84}}
  {output 945 axi_write_err_event {16-21}}
  {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
  {output 560 axi_wstrb {0-63}}
  {output 560 axi_wuser {0-7}}
  {output 560 axi_wvalid {}}
  {input 760 wbb_axi_write_req {584 589 591-594 609 613 625}}
  {input 765 wbb_axi_write_req {585-588 590 595-608 610-612 614-624}}
  {input 800 wbb_axi_write_req {0-583}}
  {input 960 wbb_axi_write_req {626-630}}
  {input 965 wbb_axi_write_req {631}}
  {input 545 wbb_axi_write_req_valid {}}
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
set reference_args {}
if { $design_budgeted } {
  set reference_args [list -reference_pin [lindex [all_registers -clock_pins] 0]]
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

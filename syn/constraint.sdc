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
    {output 815 axi_mshr_read_req_ready {}}
    {output 795 axi_mshr_read_rsp {7-446}}
    {output 800 axi_mshr_read_rsp {447-520}}
    {output 830 axi_mshr_read_rsp {1-6}}
    {output 865 axi_mshr_read_rsp {0}}
    {output 1590 axi_mshr_read_rsp {523}}
    {output 1605 axi_mshr_read_rsp {525}}
    {output 1615 axi_mshr_read_rsp {526}}
    {output 1635 axi_mshr_read_rsp {521}}
    {output 1650 axi_mshr_read_rsp {524}}
    {output 1685 axi_mshr_read_rsp {522}}
    {output 1675 axi_mshr_read_rsp_valid {}}
    {output 935 axi_read_err_event {77}}
    {output 945 axi_read_err_event {38-67 70 72-73 76}}
    {output 950 axi_read_err_event {68-69 71 74-75}}
    {output 980 axi_read_err_event {78}}
    {output 995 axi_read_err_event {10}}
    {output 1000 axi_read_err_event {12-15 37}}
    {output 1020 axi_read_err_event {11}}
    {output 1050 axi_read_err_event {17}}
    {output 1055 axi_read_err_event {28 34}}
    {output 1070 axi_read_err_event {19 21 26 29 31 36}}
    {output 1075 axi_read_err_event {16 20 22-23 25 27 32-33 35}}
    {output 1085 axi_read_err_event {30}}
    {output 1095 axi_read_err_event {18 24}}
    {output 1110 axi_read_err_event {0-1}}
    {output 1535 axi_read_err_event {80}}
    {output 1550 axi_read_err_event {83}}
    {output 1630 axi_read_err_event {2-3}}
    {output 1650 axi_read_err_event {79}}
    {output 1660 axi_read_err_event {81}}
    {output 1675 axi_read_err_event {4 9}}
    {output 1680 axi_read_err_event {6}}
    {output 1685 axi_read_err_event {82}}
    {output 1705 axi_read_err_event {8}}
    {output 1730 axi_read_err_event {5 7}}
    {output 905 axi_wbb_write_req_ready {}}
    {output 1025 axi_wbb_write_rsp {0}}
    {output 1220 axi_wbb_write_rsp {6}}
    {output 1225 axi_wbb_write_rsp {4-5}}
    {output 1230 axi_wbb_write_rsp {1 3}}
    {output 1260 axi_wbb_write_rsp {2}}
    {output 1215 axi_wbb_write_rsp_valid {}}
    {output 940 axi_write_err_event {68-69 71 74-75}}
    {output 945 axi_write_err_event {77}}
    {output 955 axi_write_err_event {39-67 70 72-73 76}}
    {output 980 axi_write_err_event {12-15}}
    {output 990 axi_write_err_event {38 78}}
    {output 995 axi_write_err_event {10}}
    {output 1000 axi_write_err_event {11}}
    {output 1010 axi_write_err_event {37}}
    {output 1040 axi_write_err_event {22-23 25-26 28-29 31 34 36}}
    {output 1050 axi_write_err_event {16 20}}
    {output 1055 axi_write_err_event {24 27 33}}
    {output 1070 axi_write_err_event {17-19 21}}
    {output 1080 axi_write_err_event {0 32 35}}
    {output 1090 axi_write_err_event {30}}
    {output 1120 axi_write_err_event {1}}
    {output 1495 axi_write_err_event {83}}
    {output 1520 axi_write_err_event {79}}
    {output 1565 axi_write_err_event {2}}
    {output 1590 axi_write_err_event {80-81}}
    {output 1595 axi_write_err_event {3 6 82}}
    {output 1605 axi_write_err_event {4}}
    {output 1660 axi_write_err_event {7-9}}
    {output 1680 axi_write_err_event {5}}
    {input 1165 mshr_axi_read_req {42-45 47}}
    {input 1170 mshr_axi_read_req {0-11 13-25 29-38 40}}
    {input 1175 mshr_axi_read_req {41 46}}
    {input 1180 mshr_axi_read_req {12 26-28 39}}
    {input 850 mshr_axi_read_req_valid {}}
    {input 1685 mshr_axi_read_rsp_ready {}}
    {input 760 wbb_axi_write_req {584-594 596-625}}
    {input 765 wbb_axi_write_req {595}}
    {input 800 wbb_axi_write_req {0-583}}
    {input 960 wbb_axi_write_req {626-631}}
    {input 665 wbb_axi_write_req_valid {}}
  }
  sfl_data_array {
    {output 1025 data_err_event {26 29 31 38-67 70 72-73 76-78}}
    {output 1030 data_err_event {68-69 71 74-75}}
    {output 1045 data_err_event {22-23 25 28 33 37}}
    {output 1055 data_err_event {30}}
    {output 1065 data_err_event {24 27 32}}
    {output 1080 data_err_event {1}}
    {output 1085 data_err_event {17}}
    {output 1090 data_err_event {10 19 21 36}}
    {output 1105 data_err_event {0 12-16 20}}
    {output 1110 data_err_event {34}}
    {output 1125 data_err_event {11 18}}
    {output 1130 data_err_event {35}}
    {output 1600 data_err_event {80}}
    {output 1620 data_err_event {81}}
    {output 1625 data_err_event {79}}
    {output 1630 data_err_event {83}}
    {output 1655 data_err_event {4 6}}
    {output 1705 data_err_event {82}}
    {output 1715 data_err_event {3 8}}
    {output 1725 data_err_event {2 7 9}}
    {output 1730 data_err_event {5}}
    {output 1160 data_ingress_wdb_free_p5 {0}}
    {output 1170 data_ingress_wdb_free_p5 {5}}
    {output 1185 data_ingress_wdb_free_p5 {1}}
    {output 1190 data_ingress_wdb_free_p5 {3}}
    {output 1205 data_ingress_wdb_free_p5 {2}}
    {output 1220 data_ingress_wdb_free_p5 {4}}
    {output 980 data_ingress_wdb_read_p4 {5}}
    {output 1010 data_ingress_wdb_read_p4 {0-4}}
    {output 825 data_mshr_fill_ready {}}
    {output 1825 data_pipe_stall_req {}}
    {output 390 data_rsp_push_p5 {105-108}}
    {output 395 data_rsp_push_p5 {95 113-115}}
    {output 400 data_rsp_push_p5 {89 98 104 135}}
    {output 405 data_rsp_push_p5 {51 75 83 96 110 120 126 129 175 189 350 354 356 370 372-373 375-376 383}}
    {output 410 data_rsp_push_p5 {29 36 42 46 49-50 52-55 57 59 64 158-160 190-191 331 341-343 351-352 357-358 360 365-369 374 381-382 384 391}}
    {output 415 data_rsp_push_p5 {20-21 23 26-28 30 32-33 38-39 41 43-45 47 111 127 174}}
    {output 420 data_rsp_push_p5 {163 165-166 171-173 177-182 192-194 196-197 346-349 362 364 378 380}}
    {output 425 data_rsp_push_p5 {84 147-148 150-151 154-155 162 183 186-188 377}}
    {output 430 data_rsp_push_p5 {5 65-66 361}}
    {output 435 data_rsp_push_p5 {25 56 99 130 156 161 169 198 275-276 281 290-291 296 312 321-322 328 338-339 344-345 359}}
    {output 440 data_rsp_push_p5 {11 19 22 24 31 34-35 37 40 48 58 60-63 85 87-88 90 97 100-102 112 116-117 119 122 128 131-134 152 167 170 176 211 213-216 220-221 223 226 228 230-234 236 238-240 277-279 282-287 292-294 297 299 301 323-325 335-337 353 379 385 387 423 427 429-430 432 435 456 458}}
    {output 445 data_rsp_push_p5 {1 4 71-72 86 94 103 109 118 185 199 217 248 263 330 332-334 355 363 371 445 462 466 469 500 508}}
    {output 450 data_rsp_push_p5 {13 16-18 67 69-70 77-78 81 121 124 153 157 164 168 252-253 340 386 390 433 442 461 471 479-481 483-484 487 491 494-495 499 503 507}}
    {output 455 data_rsp_push_p5 {8-10 12 14-15 73-74 76 79-80 82 91-93 123 125 136-138 140-146 203 212 222 227 229 235 237 242 244-247 256 329 388-389 419-420 425-426 428 436-438 440 444 446 448 459 512}}
    {output 460 data_rsp_push_p5 {3 68 139 149 184 195 225 254-255 307-310 313-318 404 410 412-413 416-417 457 464 482 498}}
    {output 465 data_rsp_push_p5 {0 200 206 210 218-219 224 259 264 305 327 395 424 474 490 493 506 510}}
    {output 470 data_rsp_push_p5 {243 298 302 326 405 407 409 411 415 418 421-422 431 434 439 441 443 447 455}}
    {output 475 data_rsp_push_p5 {202 204-205 207-209 241 249-250 257-258 260-262 267 274 289 300 306 463 470}}
    {output 480 data_rsp_push_p5 {201 304 392 394 397-399 451 465 468 472 476 485 488-489 497 501 505 509 511 516-519}}
    {output 485 data_rsp_push_p5 {2 251 265 268-269 271-272 280 288 295 303 320 396 400-401 403 408 450 452 454 467 473 477 492 496 502 504}}
    {output 490 data_rsp_push_p5 {6 266 270 273 393 402 406 414 449 453}}
    {output 495 data_rsp_push_p5 {311 319 460 475 486 514}}
    {output 500 data_rsp_push_p5 {513 515}}
    {output 505 data_rsp_push_p5 {7}}
    {output 510 data_rsp_push_p5 {478}}
    {output 885 data_rsp_push_p5 {533}}
    {output 950 data_rsp_push_p5 {520-532}}
    {output 1105 data_rsp_push_valid_p5 {}}
    {output 380 data_wbb_data_p5 {162}}
    {output 385 data_wbb_data_p5 {147 169-172 177-179}}
    {output 390 data_wbb_data_p5 {159 433 437 439-440}}
    {output 395 data_wbb_data_p5 {153 168 174 190 199 253}}
    {output 400 data_wbb_data_p5 {115 139 160 184 193 222-224 227 235-236 238 255 405 414 416 418 420 424 434 436 446-447}}
    {output 405 data_wbb_data_p5 {84-85 87 90-94 96-97 100 102-103 105-111 113-114 116-119 121 123 128 175 191 239 254 261 395 406-407 415 421-422 429-432 438 441 445 448 455}}
    {output 410 data_wbb_data_p5 {215 229-230 257-258}}
    {output 415 data_wbb_data_p5 {218-219 237 241-247 256 262 403 408-413 423 426 428 442 444}}
    {output 420 data_wbb_data_p5 {148 211-212 214 226 233-234 240 250-252 260 417 425 443}}
    {output 425 data_wbb_data_p5 {5 129-130 163 281 340 427}}
    {output 430 data_wbb_data_p5 {89 104 120 154 185 194 216 220 225 275 278-280 284-285 287 290 294-295 297-298 300 302-303 339 345 354-355 360-361 376 385-386 392 399-402 544 547 551 555 559 563 567 571}}
    {output 435 data_wbb_data_p5 {75 83 86 88 95 98-99 101 112 122 124-127 140 143-144 149 151-152 155-158 161 164-166 173 176 180-181 183 186 189 192 195-198 201 231 267 277 292 296 304 341-343 346-351 356-358 363 365 387-389 449 451 487 491 493-494 496 499 520 522 576}}
    {output 440 data_wbb_data_p5 {1 77 135-136 150 167 182 188 203 217 221 228 232 249 263 312 327 394 396-398 419 435 450 454 509 526 530 533 564 572}}
    {output 445 data_wbb_data_p5 {80-82 131 133-134 137 141-142 145-146 187 200 204-206 208-210 213 259 276 286 291 293 299 301 306 308-311 316-317 320 391 393 404 452 497 500-502 506 508 510 512 525 535 543 545 548 558 570 574}}
    {output 450 data_wbb_data_p5 {72-74 76 78-79 138 202 207 248 318-319 362 366 453 468 474 476-477 480-481 483-484 489-490 492 504 521 523 528 546 562}}
    {output 455 data_wbb_data_p5 {0 3 132 264 289 328 364 371-374 377-382 488 554}}
    {output 460 data_wbb_data_p5 {270 274 282-283 288 323 369 459 519 529 532 536 538 540 549 552-553 557 561 565 569 573 575}}
    {output 465 data_wbb_data_p5 {4 266 268-269 271-273 307 313 321-322 326 370 390 469 471 473 475 479 482 485-486 495 498 503 505 507 511 531 537 541 556 560 566 568}}
    {output 470 data_wbb_data_p5 {305 314 324-325 331 338 353 368 478 527 534 580-583}}
    {output 475 data_wbb_data_p5 {265 315 329 344 359 456 458 461-463 470 472 514-516 518 524 539 550}}
    {output 480 data_wbb_data_p5 {6 332-333 335-336 352 367 384 457 460 464-465 467 513 517}}
    {output 485 data_wbb_data_p5 {2 7 330 334 337 466}}
    {output 490 data_wbb_data_p5 {375 383 542 578}}
    {output 495 data_wbb_data_p5 {577 579}}
    {output 835 data_wbb_data_p5 {8-27 29-65 67 71}}
    {output 840 data_wbb_data_p5 {28 66 68-70}}
    {output 1150 data_wbb_data_p5 {588}}
    {output 1185 data_wbb_data_p5 {589}}
    {output 1200 data_wbb_data_p5 {587}}
    {output 1230 data_wbb_data_p5 {586}}
    {output 1260 data_wbb_data_p5 {585}}
    {output 1290 data_wbb_data_p5 {584}}
    {input 890 ingress_wdb_rdata {8 16 26 32 40 50 56 64}}
    {input 900 ingress_wdb_rdata {41}}
    {input 905 ingress_wdb_rdata {9-11 17-18 24-25 27 36-38 42-43 48-49 51 57 59}}
    {input 910 ingress_wdb_rdata {19 39 58}}
    {input 930 ingress_wdb_rdata {12 21-22 28-29 33-35 44-45 55 66-68}}
    {input 935 ingress_wdb_rdata {13-15 20 30 46-47 52-53 60-61 63 65}}
    {input 940 ingress_wdb_rdata {23 31 54 62 69-71}}
    {input 970 ingress_wdb_rdata {0 2 7}}
    {input 975 ingress_wdb_rdata {1 3-6 72-139 141-142 145-146 148-154 158-161 163-184 186 188 190-200 202 204-212 217-226 228-230 232 241-258 263-266 268-280 282-361 363-365 367-390 392-402 404-407 410-416 418-422 424-426 428 430-432 434-436 438 442 444 446-469 471-477 479-522 526-528 530 533-535 538 543 545-546 548 557-558 562 564 572 577-583}}
    {input 985 ingress_wdb_rdata {187 214 231 237 239 260 429 445 523 525 554}}
    {input 990 ingress_wdb_rdata {140 143-144 147 155-157 162 185 189 201 203 213 215-216 227 233-236 238 240 259 261-262 267 281 362 366 391 403 408-409 417 423 427 433 437 439-441 443 470 478 524 529 531-532 536-537 539-542 544 547 549-553 555-556 559-561 563 565-571 573-576}}
    {input 530 mshr_data_fill {521}}
    {input 535 mshr_data_fill {520}}
    {input 550 mshr_data_fill {522-523}}
    {input 625 mshr_data_fill {532}}
    {input 675 mshr_data_fill {413 448}}
    {input 680 mshr_data_fill {112 144 225 378 395 401 408 416 428 431 512}}
    {input 685 mshr_data_fill {85 87-89 93 96-97 115-117 120 122-125 128 142-143 145 147 155-156 164 167 169-172 174 180 182-183 185-186 190 192-193 209 217 223-224 244-245 250 252-255 259 261-263 276 284 289 291 299 304 314-315 319-320 327 338 353 359-360 362-363 366-367 373 380 383 389 398 417 432 435 438-439 442-444 446 453 464 466 471 475 484 486 490-495 499-501 504 506-507 509-511 517-518}}
    {input 690 mshr_data_fill {75 78 80-81 83-84 91-92 95 98 100 103 108 111 114 119 127 130-131 134-135 149 152-154 161 165 173 175 177 179 191 194 197-198 206 211-213 215-216 219-221 228 230 232 234 236 238 240 242-243 246-248 251 257 268-269 272 277 287 292 298 300-303 305 307-312 316-318 325 333-337 341 343-344 347-351 355-356 364-365 370-371 374 379 381 387 390-391 393 400 406-407 415 418-419 422-423 426-427 429-430 445 447 449-450 454-455 460-463 465 469-470 472-473 476-477 479 481 485 487 498 502 513 515 519}}
    {input 695 mshr_data_fill {86 102 109 160 176 226 258 271 282 285 290 295-297 313 345 368 468}}
    {input 705 mshr_data_fill {140 288 392 394 402 405 440 508}}
    {input 710 mshr_data_fill {30 33 40 72 77 104 113 118 121 126 136-138 141 146 148 151 157 162-163 166 168 178 181 184 187-189 203 205 210 214 222 227 235 249 260 323 326 331-332 352 372 377 397 404 411-412 424 437 457-458 483 488 496-497 505 516}}
    {input 715 mshr_data_fill {11 23 25 32 36 39 46-47 55-56 58-59 63 65-66 69-71 73-74 76 82 90 94 99 106-107 110 133 150 195 199-201 237 239 264-266 274 279 286 294 306 321 324 329 339-340 342 354 357-358 361 376 382 384-386 388 421 434 451-452 456 459 478 480 482 503}}
    {input 720 mshr_data_fill {27-28 34-35 42 44 48-49 52 105 129 231 409 414 433 467}}
    {input 725 mshr_data_fill {14 17 29 60-62 436}}
    {input 730 mshr_data_fill {139 159 207 280 399 403 441 489}}
    {input 735 mshr_data_fill {10 24 31 38 54 68 79 101 132 202 218 241 256 267 270 273 281 322 328 330 420 425 514}}
    {input 740 mshr_data_fill {8-9 16 19 37 41 43 45 204 233 275 369 410 474}}
    {input 745 mshr_data_fill {18 21 26 64 278 283}}
    {input 750 mshr_data_fill {1 3 5 12 15 20 51}}
    {input 755 mshr_data_fill {4 50 375}}
    {input 760 mshr_data_fill {158 196 208 229 396}}
    {input 765 mshr_data_fill {57}}
    {input 770 mshr_data_fill {0 67}}
    {input 775 mshr_data_fill {2 13}}
    {input 780 mshr_data_fill {6}}
    {input 790 mshr_data_fill {22 293}}
    {input 795 mshr_data_fill {53}}
    {input 810 mshr_data_fill {346}}
    {input 825 mshr_data_fill {7}}
    {input 895 mshr_data_fill {524-529 531}}
    {input 915 mshr_data_fill {530}}
    {input 1030 pipe_data_cmd_p3 {26-30}}
    {input 1035 pipe_data_cmd_p3 {1-12}}
    {input 1060 pipe_data_cmd_p3 {86}}
    {input 1085 pipe_data_cmd_p3 {79-80 83-84}}
    {input 1090 pipe_data_cmd_p3 {82 85}}
    {input 1095 pipe_data_cmd_p3 {20 81}}
    {input 1100 pipe_data_cmd_p3 {17}}
    {input 1115 pipe_data_cmd_p3 {0 19}}
    {input 1120 pipe_data_cmd_p3 {18}}
    {input 1145 pipe_data_cmd_p3 {16}}
    {input 1200 pipe_data_cmd_p3 {13}}
    {input 1225 pipe_data_cmd_p3 {24}}
    {input 1245 pipe_data_cmd_p3 {15}}
    {input 1520 pipe_data_cmd_p3 {23}}
    {input 1525 pipe_data_cmd_p3 {32}}
    {input 1530 pipe_data_cmd_p3 {21}}
    {input 1550 pipe_data_cmd_p3 {25 31}}
    {input 1575 pipe_data_cmd_p3 {22}}
    {input 1605 pipe_data_cmd_p3 {77}}
    {input 1640 pipe_data_cmd_p3 {75}}
    {input 1650 pipe_data_cmd_p3 {78}}
    {input 1700 pipe_data_cmd_p3 {76}}
    {input 1705 pipe_data_cmd_p3 {14 41-48}}
    {input 1725 pipe_data_cmd_p3 {33-40}}
    {input 1750 pipe_data_cmd_p3 {87}}
    {input 1765 pipe_data_cmd_p3 {52 54-55 62}}
    {input 1790 pipe_data_cmd_p3 {58}}
    {input 1795 pipe_data_cmd_p3 {49-51 53 56-57 59-61 63 65 67 74}}
    {input 1800 pipe_data_cmd_p3 {64 70 73}}
    {input 1805 pipe_data_cmd_p3 {66 68-69 71-72}}
    {input 735 pipe_stall {}}
  }
  sfl_err_rec {
    {input 200 err_events {259}}
    {input 205 err_events {260}}
    {input 210 err_events {7}}
    {input 225 err_events {5 254-255 257}}
    {input 235 err_events {2-3}}
    {input 245 err_events {4 6 8}}
    {input 250 err_events {173 341 343}}
    {input 255 err_events {170 175 177}}
    {input 260 err_events {258 261}}
    {input 265 err_events {9 171 176 331}}
    {input 275 err_events {250 344}}
    {input 280 err_events {333}}
    {input 285 err_events {256}}
    {input 290 err_events {332}}
    {input 295 err_events {418}}
    {input 300 err_events {342}}
    {input 305 err_events {81 165 340 345 425}}
    {input 320 err_events {417}}
    {input 325 err_events {172 174 427-429}}
    {input 330 err_events {415}}
    {input 335 err_events {82}}
    {input 345 err_events {507 511-512}}
    {input 350 err_events {79 338-339 509}}
    {input 355 err_events {247 251}}
    {input 360 err_events {80 249}}
    {input 375 err_events {424}}
    {input 380 err_events {83 248 335}}
    {input 385 err_events {423 426 502}}
    {input 390 err_events {500-501}}
    {input 395 err_events {334}}
    {input 400 err_events {506}}
    {input 415 err_events {422 593 596}}
    {input 425 err_events {513}}
    {input 430 err_events {419 508}}
    {input 445 err_events {416}}
    {input 450 err_events {510}}
    {input 455 err_events {584}}
    {input 460 err_events {499}}
    {input 465 err_events {595}}
    {input 475 err_events {590-591}}
    {input 490 err_events {166 503}}
    {input 495 err_events {86}}
    {input 505 err_events {163 594}}
    {input 510 err_events {597}}
    {input 515 err_events {164}}
    {input 535 err_events {583}}
    {input 540 err_events {587}}
    {input 545 err_events {586}}
    {input 555 err_events {592 669}}
    {input 560 err_events {667}}
    {input 580 err_events {585}}
    {input 600 err_events {89}}
    {input 630 err_events {91}}
    {input 655 err_events {87-88}}
    {input 660 err_events {92}}
    {input 665 err_events {93}}
    {input 670 err_events {90 167 668}}
    {input 690 err_events {670}}
    {input 710 err_events {671}}
    {input 850 err_events {119 203}}
    {input 855 err_events {24 35-36 179 186}}
    {input 860 err_events {0 421 505}}
    {input 870 err_events {120 252 289 337}}
    {input 875 err_events {1 22-23 25 34 118 168 180-184 188 202 336}}
    {input 885 err_events {354 360 536 539}}
    {input 890 err_events {178 187 189 204 262-263 270-271 273 276 290-330 450}}
    {input 895 err_events {185 269 366 534 618}}
    {input 900 err_events {169 253 420 452 455 504 620 623}}
    {input 905 err_events {274-275 277 358-359 361 363 368-369 371 532 538 615}}
    {input 910 err_events {32 264-268 272 352 355-357 437-438 515 522 540 612 614 617 619}}
    {input 915 err_events {11 18 195 200 279 362 365 367 372 439 441 521}}
    {input 920 err_events {192}}
    {input 925 err_events {198 282 444 447 528 531 537 541}}
    {input 930 err_events {27 353 364 370 436 440 453 516-520 524 572-573 575 578-579 588-589 610-611 613 621}}
    {input 935 err_events {12-16 20 28 33 37 190-191 193 196 201 205}}
    {input 940 err_events {77 442-443 445-446 448-449 451 454 456 514 523 525-527 529-530 533 535 542-571 574 576-577 580-582 616 622 624}}
    {input 945 err_events {26 29-31}}
    {input 950 err_events {10 19 21 53-76 78 236-237 239 242-243 284 287}}
    {input 955 err_events {38-52 194 197 199 206-235 238 240-241 244-246 278 281 283 288}}
    {input 960 err_events {347}}
    {input 965 err_events {286}}
    {input 970 err_events {280 285 457}}
    {input 975 err_events {17 117 605}}
    {input 980 err_events {116 348-351 373}}
    {input 985 err_events {346 430-431 625}}
    {input 990 err_events {458 498 599 606}}
    {input 1000 err_events {111 414 598 607 609 626-666}}
    {input 1005 err_events {432-435 600-604 608}}
    {input 1010 err_events {110 112 114-115}}
    {input 1015 err_events {113}}
    {input 1025 err_events {459-487 490 492-493 496}}
    {input 1030 err_events {404-405 407 410-411}}
    {input 1035 err_events {374-403 406 408-409 412 497}}
    {input 1045 err_events {413 488-489 491 494-495}}
    {input 1100 err_events {95}}
    {input 1110 err_events {108}}
    {input 1115 err_events {109}}
    {input 1120 err_events {94 105}}
    {input 1130 err_events {102}}
    {input 1150 err_events {96-100 104}}
    {input 1155 err_events {103}}
    {input 1190 err_events {101}}
    {input 1200 err_events {107}}
    {input 1230 err_events {106}}
    {input 1255 err_events {129-136}}
    {input 1265 err_events {84 121}}
    {input 1285 err_events {122-128}}
    {input 1290 err_events {85}}
    {input 1315 err_events {140 142-143 153}}
    {input 1325 err_events {152 155 158-159}}
    {input 1330 err_events {137-139 141 144-151 154 156-157 160 162}}
    {input 1335 err_events {161}}
    {output 965 err_regs_status {12}}
    {output 970 err_regs_status {38}}
    {output 975 err_regs_status {41-42}}
    {output 980 err_regs_status {28-29 83 97}}
    {output 985 err_regs_status {40 92 118 129}}
    {output 990 err_regs_status {3 9 60 67 100 117}}
    {output 995 err_regs_status {0 2 4 6-7 20 22-23 25 31 50 59 64 71 79 82 87 98 103 106 111 120 130}}
    {output 1000 err_regs_status {5 14 16 18-19 33 46 61 66 84-85 90 105 107 122-124 126}}
    {output 1005 err_regs_status {15 17 21 24 30 37 47-48 63 65 74 76-77 88 91 94 102 104 119}}
    {output 1010 err_regs_status {10-11 26 35 39 43 51-52 58 99}}
    {output 1015 err_regs_status {8 27 36 44 49 89 96 101 108 110}}
    {output 1020 err_regs_status {54 56 75 109 116}}
    {output 1025 err_regs_status {13 34 45 55 57 68 72 78 81 93 128}}
    {output 1030 err_regs_status {1 32 70 73}}
    {output 1035 err_regs_status {62 125}}
    {output 1040 err_regs_status {80 86 95 114}}
    {output 1050 err_regs_status {115 121}}
    {output 1060 err_regs_status {112-113}}
    {output 1065 err_regs_status {127}}
    {output 1070 err_regs_status {53}}
    {output 1095 err_regs_status {69}}
    {input 795 regs_err_ctrl {5 7}}
    {input 800 regs_err_ctrl {17}}
    {input 815 regs_err_ctrl {11-12}}
    {input 830 regs_err_ctrl {2 4 9}}
    {input 835 regs_err_ctrl {6 8}}
    {input 840 regs_err_ctrl {1 10 13}}
    {input 845 regs_err_ctrl {3}}
    {input 990 regs_err_ctrl {0}}
    {input 1065 regs_err_ctrl {15}}
    {input 1115 regs_err_ctrl {14}}
    {input 1120 regs_err_ctrl {28}}
    {input 1135 regs_err_ctrl {29}}
    {input 1155 regs_err_ctrl {22 26}}
    {input 1165 regs_err_ctrl {24}}
    {input 1170 regs_err_ctrl {19 23 25 30}}
    {input 1175 regs_err_ctrl {27}}
    {input 1200 regs_err_ctrl {21}}
    {input 1205 regs_err_ctrl {16}}
    {input 1240 regs_err_ctrl {18 20}}
  }
  sfl_ingress {
    {input 760 data_ingress_wdb_free_p5 {4}}
    {input 780 data_ingress_wdb_free_p5 {2}}
    {input 795 data_ingress_wdb_free_p5 {3}}
    {input 800 data_ingress_wdb_free_p5 {1}}
    {input 810 data_ingress_wdb_free_p5 {5}}
    {input 825 data_ingress_wdb_free_p5 {0}}
    {input 970 data_ingress_wdb_read_p4 {0-4}}
    {input 1000 data_ingress_wdb_read_p4 {5}}
    {output 1010 ingress_err_event {17}}
    {output 1025 ingress_err_event {38-52}}
    {output 1030 ingress_err_event {10 19 21 53-76 78}}
    {output 1035 ingress_err_event {26 29-31}}
    {output 1040 ingress_err_event {77}}
    {output 1045 ingress_err_event {12-16 20 28 37}}
    {output 1050 ingress_err_event {27 33}}
    {output 1065 ingress_err_event {11 18}}
    {output 1070 ingress_err_event {32}}
    {output 1105 ingress_err_event {22-23 25 34}}
    {output 1110 ingress_err_event {1}}
    {output 1120 ingress_err_event {0}}
    {output 1125 ingress_err_event {24 36}}
    {output 1130 ingress_err_event {35}}
    {output 1600 ingress_err_event {83}}
    {output 1620 ingress_err_event {80}}
    {output 1630 ingress_err_event {79}}
    {output 1645 ingress_err_event {82}}
    {output 1675 ingress_err_event {81}}
    {output 1715 ingress_err_event {9}}
    {output 1735 ingress_err_event {4 6}}
    {output 1740 ingress_err_event {8}}
    {output 1745 ingress_err_event {2-3}}
    {output 1760 ingress_err_event {5}}
    {output 1770 ingress_err_event {7}}
    {output 595 ingress_maint_op_taken {}}
    {output 755 ingress_mshr_wdb_grant {}}
    {output 720 ingress_pipe_op_p0 {64}}
    {output 750 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {output 760 ingress_pipe_op_p0 {69-71 78-81}}
    {output 775 ingress_pipe_op_p0 {110-137}}
    {output 800 ingress_pipe_op_p0 {138}}
    {output 835 ingress_pipe_op_p0 {141}}
    {output 860 ingress_pipe_op_p0 {94-100 140 142}}
    {output 865 ingress_pipe_op_p0 {102-108}}
    {output 870 ingress_pipe_op_p0 {143}}
    {output 880 ingress_pipe_op_p0 {101}}
    {output 885 ingress_pipe_op_p0 {54-55 109}}
    {output 895 ingress_pipe_op_p0 {144}}
    {output 910 ingress_pipe_op_p0 {3}}
    {output 915 ingress_pipe_op_p0 {139}}
    {output 920 ingress_pipe_op_p0 {28-53}}
    {output 930 ingress_pipe_op_p0 {0-2}}
    {output 950 ingress_pipe_op_p0 {8-10}}
    {output 965 ingress_pipe_op_p0 {4-7}}
    {output 975 ingress_pipe_op_p0 {11}}
    {output 1005 ingress_pipe_op_p0 {12-18}}
    {output 1010 ingress_pipe_op_p0 {20-26}}
    {output 1030 ingress_pipe_op_p0 {19 27}}
    {output 1040 ingress_pipe_op_p0 {57}}
    {output 1045 ingress_pipe_op_p0 {56}}
    {output 1070 ingress_pipe_op_p0 {58}}
    {output 1125 ingress_pipe_op_p0 {146}}
    {output 1170 ingress_pipe_op_p0 {145}}
    {output 1935 ingress_pipe_stall_req {}}
    {output 975 ingress_req_err_event {12-16 20}}
    {output 980 ingress_req_err_event {10 19 21 38-78}}
    {output 990 ingress_req_err_event {11 18}}
    {output 995 ingress_req_err_event {37}}
    {output 1010 ingress_req_err_event {17}}
    {output 1040 ingress_req_err_event {28 34 36}}
    {output 1050 ingress_req_err_event {0-1 33}}
    {output 1055 ingress_req_err_event {22-23 25}}
    {output 1070 ingress_req_err_event {24 26 29 31}}
    {output 1080 ingress_req_err_event {27 32 35}}
    {output 1090 ingress_req_err_event {30}}
    {output 1270 ingress_req_err_event {83}}
    {output 1290 ingress_req_err_event {82}}
    {output 1310 ingress_req_err_event {80}}
    {output 1420 ingress_req_err_event {79}}
    {output 1425 ingress_req_err_event {4 81}}
    {output 1470 ingress_req_err_event {9}}
    {output 1475 ingress_req_err_event {6}}
    {output 1505 ingress_req_err_event {2-3}}
    {output 1515 ingress_req_err_event {7}}
    {output 1565 ingress_req_err_event {5 8}}
    {output 990 ingress_wdb_rdata {140 143-144 147 155-157 162 185 189 201 203 213 215-216 227 233-236 238 240 259 261-262 267 281 362 366 391 403 408-409 417 423 427 433 437 439-441 443 470 478 524 529 531-532 536-537 539-542 544 547 549-553 555-556 559-561 563 565-571 573-576}}
    {output 995 ingress_wdb_rdata {187 214 231 237 239 260 429 445 523 525 554}}
    {output 1005 ingress_wdb_rdata {1 3-6 72-139 141-142 145-146 148-154 158-161 163-184 186 188 190-200 202 204-212 217-226 228-230 232 241-258 263-266 268-280 282-361 363-365 367-390 392-402 404-407 410-416 418-422 424-426 428 430-432 434-436 438 442 444 446-469 471-477 479-522 526-528 530 533-535 538 543 545-546 548 557-558 562 564 572 577-583}}
    {output 1010 ingress_wdb_rdata {0 2 7}}
    {output 1040 ingress_wdb_rdata {23 54 62 69-71}}
    {output 1045 ingress_wdb_rdata {14-15 20 30-31 46-47 52-53 60-61 63 65}}
    {output 1050 ingress_wdb_rdata {12-13 21-22 28-29 33-35 44-45 55 66-68}}
    {output 1075 ingress_wdb_rdata {10-11 17-19 27 36-39 42 48-49 51 57-59}}
    {output 1080 ingress_wdb_rdata {9 24-25 41 43}}
    {output 1090 ingress_wdb_rdata {8 16 26 32 40 50 56 64}}
    {input 845 maint_ingress_init_done {}}
    {input 430 maint_ingress_op {14 16 22 24}}
    {input 435 maint_ingress_op {17 25 58}}
    {input 440 maint_ingress_op {56}}
    {input 450 maint_ingress_op {19 27 57}}
    {input 455 maint_ingress_op {6 8 12 20}}
    {input 460 maint_ingress_op {9}}
    {input 470 maint_ingress_op {15 23}}
    {input 480 maint_ingress_op {4 11 13 18 21 26}}
    {input 490 maint_ingress_op {10}}
    {input 495 maint_ingress_op {5}}
    {input 510 maint_ingress_op {7}}
    {input 1055 maint_ingress_op {0-3 28-55}}
    {input 525 maint_ingress_op_valid {}}
    {input 755 mshr_ingress_wdb_free {4}}
    {input 760 mshr_ingress_wdb_free {3}}
    {input 765 mshr_ingress_wdb_free {5}}
    {input 785 mshr_ingress_wdb_free {1-2}}
    {input 795 mshr_ingress_wdb_free {0}}
    {input 745 mshr_ingress_wdb_read {5}}
    {input 1100 mshr_ingress_wdb_read {3}}
    {input 1105 mshr_ingress_wdb_read {0-2 4}}
    {input 605 pipe_ingress_hold {}}
    {input 670 pipe_ingress_outcome_p3 {12}}
    {input 675 pipe_ingress_outcome_p3 {11 14}}
    {input 685 pipe_ingress_outcome_p3 {13}}
    {input 700 pipe_ingress_outcome_p3 {15}}
    {input 990 pipe_ingress_outcome_p3 {16}}
    {input 1220 pipe_ingress_outcome_p3 {8}}
    {input 1280 pipe_ingress_outcome_p3 {0}}
    {input 1310 pipe_ingress_outcome_p3 {1}}
    {input 1315 pipe_ingress_outcome_p3 {3}}
    {input 1335 pipe_ingress_outcome_p3 {4}}
    {input 1340 pipe_ingress_outcome_p3 {9}}
    {input 1350 pipe_ingress_outcome_p3 {2}}
    {input 1370 pipe_ingress_outcome_p3 {5 10}}
    {input 1375 pipe_ingress_outcome_p3 {6}}
    {input 1385 pipe_ingress_outcome_p3 {7}}
    {input 735 pipe_stall {}}
    {input 520 wake {3-4 6 19-20 22 35-36 38 51-52 54}}
    {input 525 wake {5 12 21 28 37 44 53 60}}
    {input 530 wake {14 16 24 30-32 46 48 55-56 62-64}}
    {input 535 wake {7-8 10 13 15 17-18 23 25-26 29 33-34 39-42 45 47 50 57-58 61 65-66}}
    {input 540 wake {9 11 27 43 49 59}}
    {input 580 wake {118}}
    {input 585 wake {116}}
    {input 590 wake {84 115}}
    {input 595 wake {67 76 78-79 85-86 99-100 117 119 121}}
    {input 600 wake {77 80 83 101 120}}
    {input 605 wake {70 87-88 108}}
    {input 610 wake {68 89 102-104}}
    {input 615 wake {69 71 73 75 81 94 96 105 110-112 114 127}}
    {input 620 wake {74 92-93 95 109 113 122}}
    {input 625 wake {72 90 97 106-107}}
    {input 630 wake {91 124}}
    {input 635 wake {98 128 130}}
    {input 640 wake {82 125-126 129}}
    {input 665 wake {123}}
    {input 765 wake {1}}
    {input 930 wake {2}}
    {input 1520 wake {0}}
  }
  sfl_maint {
    {input 610 cfg_live {66}}
    {input 635 cfg_live {68}}
    {input 665 cfg_live {65}}
    {input 670 cfg_live {64}}
    {input 685 cfg_live {70}}
    {input 695 cfg_live {67}}
    {input 715 cfg_live {69}}
    {input 855 cfg_live {32-33 48 50-51 56}}
    {input 860 cfg_live {35 38 40-41 43 46 49 57-58}}
    {input 865 cfg_live {59}}
    {input 885 cfg_live {34 37 52-53 60-61}}
    {input 890 cfg_live {16 19 36 39 42 54-55 62-63}}
    {input 895 cfg_live {0-1 3 6 8-9 11 17-18 24-27 44-45 47}}
    {input 900 cfg_live {14}}
    {input 920 cfg_live {21 29}}
    {input 925 cfg_live {2 4-5 10 13 20 22-23 28 31}}
    {input 930 cfg_live {7 12 15 30}}
    {input 1390 ingress_maint_op_taken {}}
    {output 1135 maint_ingress_init_done {}}
    {output 925 maint_ingress_op {0-3 28-55}}
    {output 1470 maint_ingress_op {7}}
    {output 1485 maint_ingress_op {5}}
    {output 1490 maint_ingress_op {10}}
    {output 1500 maint_ingress_op {4 11 18 26}}
    {output 1505 maint_ingress_op {13 21}}
    {output 1510 maint_ingress_op {15 23}}
    {output 1520 maint_ingress_op {9}}
    {output 1525 maint_ingress_op {6 8 12 20}}
    {output 1530 maint_ingress_op {19 27 57}}
    {output 1540 maint_ingress_op {56}}
    {output 1545 maint_ingress_op {17 25}}
    {output 1550 maint_ingress_op {16 24 58}}
    {output 1555 maint_ingress_op {14 22}}
    {output 1460 maint_ingress_op_valid {}}
    {output 1015 maint_pred_flush {0-1}}
    {output 1045 maint_pred_flush {2}}
    {output 1105 maint_sampler_rotate {}}
    {output 980 maint_status {40}}
    {output 995 maint_status {35}}
    {output 1000 maint_status {38}}
    {output 1005 maint_status {1 34}}
    {output 1020 maint_status {33 36}}
    {output 1025 maint_status {0}}
    {output 1030 maint_status {25 31}}
    {output 1035 maint_status {20 29}}
    {output 1040 maint_status {19 26 37}}
    {output 1045 maint_status {30}}
    {output 1050 maint_status {18 21 24}}
    {output 1060 maint_status {2}}
    {output 1065 maint_status {22}}
    {output 1070 maint_status {10 28 32}}
    {output 1075 maint_status {11}}
    {output 1080 maint_status {5 9 12}}
    {output 1085 maint_status {4 6}}
    {output 1090 maint_status {8 13-14}}
    {output 1100 maint_status {3 7 15 17 27}}
    {output 1105 maint_status {16 23}}
    {output 1985 maint_status {39}}
    {input 1075 pipe_maint_outcome_p3 {19}}
    {input 1135 pipe_maint_outcome_p3 {3-6}}
    {input 1180 pipe_maint_outcome_p3 {2}}
    {input 1200 pipe_maint_outcome_p3 {1}}
    {input 1275 pipe_maint_outcome_p3 {18}}
    {input 1340 pipe_maint_outcome_p3 {0}}
    {input 1515 pipe_maint_outcome_p3 {17}}
    {input 1520 pipe_maint_outcome_p3 {16}}
    {input 1605 pipe_maint_outcome_p3 {7}}
    {input 1660 pipe_maint_outcome_p3 {14}}
    {input 1670 pipe_maint_outcome_p3 {8-13 15}}
    {input 1020 pred_init_done {}}
    {input 995 pred_maint_flush_done {}}
    {input 795 regs_maint_cmd {6}}
    {input 800 regs_maint_cmd {7-8}}
    {input 810 regs_maint_cmd {9}}
    {input 995 regs_maint_cmd {16}}
    {input 1005 regs_maint_cmd {10-15 17}}
    {input 1015 regs_maint_cmd {4-5}}
    {input 1020 regs_maint_cmd {18-32 34-40 42-46 48 50-59}}
    {input 1025 regs_maint_cmd {33 41 47 49}}
    {input 1060 regs_maint_cmd {60-61}}
    {input 1065 regs_maint_cmd {63}}
    {input 1075 regs_maint_cmd {62}}
    {input 1220 regs_maint_cmd {64}}
    {input 1390 regs_maint_cmd {2}}
    {input 1410 regs_maint_cmd {0}}
    {input 1420 regs_maint_cmd {3}}
    {input 1435 regs_maint_cmd {1}}
    {input 1015 sampler_init_done {}}
    {input 1010 wbb_tracker_busy {26}}
    {input 1015 wbb_tracker_busy {0-1 3-6 9 12 14-15 17-19 21-24 27 32 34 36-38 41-43 46-47 50-58 61-62}}
    {input 1020 wbb_tracker_busy {2 7-8 10-11 13 25 30-31 33 39 48-49 60 63}}
    {input 1025 wbb_tracker_busy {28-29 40 44-45}}
    {input 1030 wbb_tracker_busy {16 20 35 59}}
    {input 910 wbb_tracker_error {17 39 48 56}}
    {input 915 wbb_tracker_error {0-3 6-7 10 13 18-20 24 27-28 30 33 38 44-45 49-50 52-53 55 61-62}}
    {input 920 wbb_tracker_error {5 12 32 58}}
    {input 930 wbb_tracker_error {15 37 51}}
    {input 935 wbb_tracker_error {4 8-9 11 14 21 25-26 31 34-36 40-41 43 46-47 54 59 63}}
    {input 940 wbb_tracker_error {16 22-23 29 42 57 60}}
    {input 520 wbb_tracker_freed {0-1 3 16-17 19 32-33 35 48-49 51}}
    {input 525 wbb_tracker_freed {2 9 18 25 34 41 50 57}}
    {input 530 wbb_tracker_freed {11 13 21 27-29 43 45 52-53 59-61}}
    {input 535 wbb_tracker_freed {4-5 7 10 12 14-15 20 22-23 26 30-31 36-39 42 44 47 54-55 58 62-63}}
    {input 540 wbb_tracker_freed {6 8 24 40 46 56}}
  }
  sfl_mshr {
    {input 1165 axi_mshr_read_req_ready {}}
    {input 295 axi_mshr_read_rsp {522}}
    {input 330 axi_mshr_read_rsp {524}}
    {input 345 axi_mshr_read_rsp {521}}
    {input 365 axi_mshr_read_rsp {526}}
    {input 375 axi_mshr_read_rsp {525}}
    {input 395 axi_mshr_read_rsp {523}}
    {input 1115 axi_mshr_read_rsp {0}}
    {input 1150 axi_mshr_read_rsp {1-6}}
    {input 1180 axi_mshr_read_rsp {447-520}}
    {input 1185 axi_mshr_read_rsp {7-446}}
    {input 305 axi_mshr_read_rsp_valid {}}
    {input 1155 data_mshr_fill_ready {}}
    {input 1230 ingress_mshr_wdb_grant {}}
    {input 890 ingress_wdb_rdata {8 16 26 32 40 50 56 64}}
    {input 900 ingress_wdb_rdata {41}}
    {input 905 ingress_wdb_rdata {9-11 17-18 24-25 27 36-38 42-43 48-49 51 57 59}}
    {input 910 ingress_wdb_rdata {19 39 58}}
    {input 930 ingress_wdb_rdata {12 21-22 28-29 33-35 44-45 55 66-68}}
    {input 935 ingress_wdb_rdata {13-15 20 30 46-47 52-53 60-61 63 65}}
    {input 940 ingress_wdb_rdata {23 31 54 62 69-71}}
    {input 970 ingress_wdb_rdata {0 2 7}}
    {input 975 ingress_wdb_rdata {1 3-6 72-139 141-142 145-146 148-154 158-161 163-184 186 188 190-200 202 204-212 217-226 228-230 232 241-258 263-266 268-280 282-361 363-365 367-390 392-402 404-407 410-416 418-422 424-426 428 430-432 434-436 438 442 444 446-469 471-477 479-522 526-528 530 533-535 538 543 545-546 548 557-558 562 564 572 577-583}}
    {input 985 ingress_wdb_rdata {187 214 231 237 239 260 429 445 523 525 554}}
    {input 990 ingress_wdb_rdata {140 143-144 147 155-157 162 185 189 201 203 213 215-216 227 233-236 238 240 259 261-262 267 281 362 366 391 403 408-409 417 423 427 433 437 439-441 443 470 478 524 529 531-532 536-537 539-542 544 547 549-553 555-556 559-561 563 565-571 573-576}}
    {output 1055 mshr_any_free {}}
    {output 805 mshr_axi_read_req {12 26-28 39 46}}
    {output 810 mshr_axi_read_req {0-11 13-25 29-38 40-41}}
    {output 820 mshr_axi_read_req {42-45 47}}
    {output 1130 mshr_axi_read_req_valid {}}
    {output 295 mshr_axi_read_rsp_ready {}}
    {output 1065 mshr_data_fill {530}}
    {output 1085 mshr_data_fill {524-529 531}}
    {output 1155 mshr_data_fill {7}}
    {output 1175 mshr_data_fill {346}}
    {output 1190 mshr_data_fill {53}}
    {output 1195 mshr_data_fill {22 293}}
    {output 1205 mshr_data_fill {2 6}}
    {output 1210 mshr_data_fill {0 13}}
    {output 1215 mshr_data_fill {57 67}}
    {output 1220 mshr_data_fill {158 196 208}}
    {output 1225 mshr_data_fill {4 50 229 375 396}}
    {output 1230 mshr_data_fill {1 3 5 15 20 51}}
    {output 1235 mshr_data_fill {12 21 26 64 278 283}}
    {output 1240 mshr_data_fill {9 16 18-19 37 41 43 204 233 275 369}}
    {output 1245 mshr_data_fill {8 10 31 38 45 54 68 79 101 132 202 218 241 256 267 270 273 281 322 328 410 420 425 474 514}}
    {output 1250 mshr_data_fill {24 139 207 280 330 399 403 441 489}}
    {output 1255 mshr_data_fill {17 60-62 159 436}}
    {output 1260 mshr_data_fill {14 27-29 34-35 49 231 409 467}}
    {output 1265 mshr_data_fill {11 23 36 39 42 44 46-48 52 55 58-59 63 65-66 69-71 73-74 76 82 90 94 105-107 110 129 150 200-201 237 239 264-265 279 286 294 306 321 324 339-340 342 354 361 382 384-386 414 421 433 452 459 478 482}}
    {output 1270 mshr_data_fill {25 30 32-33 40 56 72 77 99 113 118 121 126 133 136-138 141 148 151 157 162-163 166 168 178 181 184 188-189 195 199 203 205 214 222 227 235 249 260 266 274 323 326 329 331-332 352 357-358 372 376 388 397 404 411-412 424 434 437 451 456-457 480 483 488 496-497 503 505 516}}
    {output 1275 mshr_data_fill {104 140 146 187 210 288 377 392 394 440 458 508}}
    {output 1280 mshr_data_fill {402 405}}
    {output 1285 mshr_data_fill {160 176 285 295-297 313 345}}
    {output 1290 mshr_data_fill {78 80-81 83-84 86 91-92 98 100 102-103 108-109 111 114 119 127 130 134 153-154 161 165 177 179 197 211-213 215-216 219-221 226 228 230 234 236 238 242-243 247 251 257-258 268-269 271-272 277 282 287 290 292 300-302 305 307-312 325 333-334 336-337 341 344 347 350-351 356 365 368 370-371 374 387 390-391 400 406-407 418-419 422-423 429-430 449-450 455 460-463 468 470 473 479 485 487 513 515}}
    {output 1295 mshr_data_fill {75 85 87-88 93 95-97 115-117 120 122-124 128 131 135 142-143 145 147 149 152 155-156 164 167 169-175 180 182-183 185-186 190-191 193-194 198 206 209 217 223-224 232 240 244-246 248 252-255 259 261-263 276 284 289 291 298-299 303-304 314-320 327 335 338 343 348-349 353 355 359-360 362-364 366-367 373 379-381 383 389 393 398 415 426-427 432 435 438-439 442-447 453-454 464-466 469 471-472 475-477 481 484 486 490-494 498-502 506-507 509-511 517-519}}
    {output 1300 mshr_data_fill {89 112 125 144 192 225 250 378 395 401 408 416-417 428 431 495 504 512}}
    {output 1305 mshr_data_fill {413 448}}
    {output 1360 mshr_data_fill {532}}
    {output 1430 mshr_data_fill {523}}
    {output 1435 mshr_data_fill {522}}
    {output 1445 mshr_data_fill {520}}
    {output 1450 mshr_data_fill {521}}
    {output 1315 mshr_freed {56}}
    {output 1340 mshr_freed {58}}
    {output 1345 mshr_freed {15 31 59 62-63}}
    {output 1350 mshr_freed {57 61}}
    {output 1355 mshr_freed {5 23-24 30}}
    {output 1360 mshr_freed {7 25-26 39-40 42 46 55}}
    {output 1365 mshr_freed {4 6 8 14 27-29 38 43-45 47 60}}
    {output 1370 mshr_freed {1-2 22 36-37}}
    {output 1375 mshr_freed {3 20-21 35 41}}
    {output 1380 mshr_freed {10 13 16 34 53}}
    {output 1385 mshr_freed {0 9 11-12 18-19 32-33 54}}
    {output 1390 mshr_freed {17 48 50 52}}
    {output 1395 mshr_freed {49}}
    {output 1400 mshr_freed {51}}
    {output 1185 mshr_ingress_wdb_free {0}}
    {output 1195 mshr_ingress_wdb_free {1-2}}
    {output 1220 mshr_ingress_wdb_free {3 5}}
    {output 1230 mshr_ingress_wdb_free {4}}
    {output 875 mshr_ingress_wdb_read {4}}
    {output 880 mshr_ingress_wdb_read {0-3}}
    {output 1235 mshr_ingress_wdb_read {5}}
    {output 1910 mshr_pipe_free_count {3}}
    {output 1925 mshr_pipe_free_count {6}}
    {output 1930 mshr_pipe_free_count {0}}
    {output 1945 mshr_pipe_free_count {2 4-5}}
    {output 1950 mshr_pipe_free_count {1}}
    {output 1015 mshr_pipe_free_index {1}}
    {output 1025 mshr_pipe_free_index {2}}
    {output 1045 mshr_pipe_free_index {0}}
    {output 1075 mshr_pipe_free_index {3}}
    {output 1105 mshr_pipe_free_index {5}}
    {output 1110 mshr_pipe_free_index {4}}
    {output 965 mshr_pipe_join_ok_p3 {}}
    {output 80 mshr_pipe_lookup_p1 {22}}
    {output 130 mshr_pipe_lookup_p1 {20}}
    {output 165 mshr_pipe_lookup_p1 {19}}
    {output 170 mshr_pipe_lookup_p1 {21}}
    {output 235 mshr_pipe_lookup_p1 {18}}
    {output 255 mshr_pipe_lookup_p1 {16-17}}
    {output 530 mshr_pipe_lookup_p1 {6}}
    {output 540 mshr_pipe_lookup_p1 {1 3 14}}
    {output 545 mshr_pipe_lookup_p1 {2 12}}
    {output 550 mshr_pipe_lookup_p1 {5 11}}
    {output 555 mshr_pipe_lookup_p1 {0 4 8 10 13 15}}
    {output 560 mshr_pipe_lookup_p1 {7 9}}
    {output 965 mshr_rsp_fill_push {0-532}}
    {output 1025 mshr_rsp_fill_push {533}}
    {output 1135 mshr_rsp_fill_push_valid {}}
    {input 140 pipe_mshr_check_p3 {43}}
    {input 185 pipe_mshr_check_p3 {45}}
    {input 190 pipe_mshr_check_p3 {44}}
    {input 220 pipe_mshr_check_p3 {48}}
    {input 225 pipe_mshr_check_p3 {46}}
    {input 255 pipe_mshr_check_p3 {47}}
    {input 345 pipe_mshr_check_p3 {16 20 23 29 34 38}}
    {input 350 pipe_mshr_check_p3 {17 21 26 39}}
    {input 355 pipe_mshr_check_p3 {8 11 18-19 27-28 33 35 37 40-41}}
    {input 360 pipe_mshr_check_p3 {4-5 7 9-10 12-15}}
    {input 365 pipe_mshr_check_p3 {1-3 42}}
    {input 370 pipe_mshr_check_p3 {22 24 30-31}}
    {input 375 pipe_mshr_check_p3 {25 32 36}}
    {input 380 pipe_mshr_check_p3 {6}}
    {input 400 pipe_mshr_check_p3 {0}}
    {input 900 pipe_mshr_cmd_p3 {17}}
    {input 955 pipe_mshr_cmd_p3 {47-53 55-56 58-72}}
    {input 960 pipe_mshr_cmd_p3 {37-46 54 57}}
    {input 965 pipe_mshr_cmd_p3 {35}}
    {input 970 pipe_mshr_cmd_p3 {31-34 36}}
    {input 985 pipe_mshr_cmd_p3 {30}}
    {input 1010 pipe_mshr_cmd_p3 {23-24 27-29}}
    {input 1015 pipe_mshr_cmd_p3 {26}}
    {input 1020 pipe_mshr_cmd_p3 {25}}
    {input 1030 pipe_mshr_cmd_p3 {0-4}}
    {input 1035 pipe_mshr_cmd_p3 {5-16}}
    {input 1235 pipe_mshr_cmd_p3 {18 20-21}}
    {input 1240 pipe_mshr_cmd_p3 {19}}
    {input 1245 pipe_mshr_cmd_p3 {22}}
    {input 1335 pipe_mshr_cmd_p3 {74}}
    {input 1340 pipe_mshr_cmd_p3 {78}}
    {input 1345 pipe_mshr_cmd_p3 {77}}
    {input 1350 pipe_mshr_cmd_p3 {76}}
    {input 1355 pipe_mshr_cmd_p3 {73 79}}
    {input 1365 pipe_mshr_cmd_p3 {75}}
    {input 1435 pipe_mshr_cmd_p3 {80}}
    {input 635 pipe_mshr_lookup_p1 {0}}
    {input 640 pipe_mshr_lookup_p1 {7}}
    {input 645 pipe_mshr_lookup_p1 {2 6}}
    {input 650 pipe_mshr_lookup_p1 {1 3}}
    {input 655 pipe_mshr_lookup_p1 {4}}
    {input 660 pipe_mshr_lookup_p1 {5}}
    {input 780 pipe_mshr_lookup_p1 {50}}
    {input 810 pipe_mshr_lookup_p1 {23 39}}
    {input 840 pipe_mshr_lookup_p1 {15}}
    {input 850 pipe_mshr_lookup_p1 {40}}
    {input 855 pipe_mshr_lookup_p1 {36 48}}
    {input 865 pipe_mshr_lookup_p1 {26 31 44}}
    {input 870 pipe_mshr_lookup_p1 {45}}
    {input 880 pipe_mshr_lookup_p1 {21 29}}
    {input 885 pipe_mshr_lookup_p1 {27}}
    {input 910 pipe_mshr_lookup_p1 {13}}
    {input 930 pipe_mshr_lookup_p1 {38 43}}
    {input 945 pipe_mshr_lookup_p1 {16 20}}
    {input 950 pipe_mshr_lookup_p1 {19}}
    {input 955 pipe_mshr_lookup_p1 {8}}
    {input 960 pipe_mshr_lookup_p1 {10}}
    {input 965 pipe_mshr_lookup_p1 {12}}
    {input 970 pipe_mshr_lookup_p1 {41 46-47}}
    {input 975 pipe_mshr_lookup_p1 {25 49}}
    {input 980 pipe_mshr_lookup_p1 {17 32-33 37}}
    {input 985 pipe_mshr_lookup_p1 {22}}
    {input 990 pipe_mshr_lookup_p1 {18 28 30}}
    {input 995 pipe_mshr_lookup_p1 {9 11 14 35 42}}
    {input 1005 pipe_mshr_lookup_p1 {34}}
    {input 1010 pipe_mshr_lookup_p1 {24}}
    {input 1055 rsp_mshr_fill_freed {}}
  }
  sfl_partition_ctrl {
    {input 250 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4 41 504 508-509}}
    {input 650 cfg {505}}
    {input 655 cfg {74 136 157 248 360}}
    {input 660 cfg {44 159}}
    {input 665 cfg {75 78 249 312 428}}
    {input 670 cfg {152-153 250-251 280 364 507 510}}
    {input 675 cfg {40 42 48-49 51 154-156 171 232 264 424 506}}
    {input 680 cfg {5 50 59 425}}
    {input 685 cfg {45-46 57 72 76 137 158 314 361 427}}
    {input 690 cfg {47 56 58 73 79 138 200-201 282 344 366-367 426 542}}
    {input 695 cfg {77 160-161 189 281 284 313 345 362 365}}
    {input 700 cfg {91 168-170 172 233 266 283 346 472 488-489 492}}
    {input 705 cfg {60-61 64 95 258 265 297 300 456 541 544}}
    {input 710 cfg {6 62 88 120 176 185 235 252 289 296 320 331 363}}
    {input 715 cfg {65 82 89-90 121 162 184 350 382 475 523 543 545}}
    {input 720 cfg {66 80 124 140-142 163 174 186 188 202 216-217 319 347 349 381 383 474 491}}
    {input 725 cfg {123 190 218 225-226 234 298 378-380 437 490}}
    {input 730 cfg {7 43 63 81 83 92 107 122 127 177 220-221 224 240 256 329-330 332 412 434 457 473}}
    {input 735 cfg {94 129 143 173 178-179 238-239 257 259 299 302 315 321 328 351 353 376-377 411 435 440 458 528 536-537}}
    {input 740 cfg {128 139 145-147 187 191 204 227 236-237 241 253-254 267 288 303-305 316 348 354 476 478 513 522 524 529-530 538 540}}
    {input 745 cfg {104-105 125 144 148 219 223 269-270 285 287 318 322 352 433 511 520 526-527}}
    {input 750 cfg {93 96 106 108 126 130 206-208 242 271 286 414 430 436 495 512 521}}
    {input 755 cfg {97 109-112 192-193 205 209 255 273 290-291 370 408-409 413 415 431 460 464 497 525 531}}
    {input 760 cfg {131 175 210-211 268 272 317 323 368 429 441 444 477 479}}
    {input 765 cfg {113 195 301 392 410 462-463 466 480}}
    {input 770 cfg {194 196 222 260-261 371 384-385 393 442 445 459 465}}
    {input 775 cfg {132 197 203 274 447 461 493-494 496 498-499 539}}
    {input 780 cfg {68 98-99 228 243 334-335 337 355 394 432 443 467}}
    {input 785 cfg {10 14 18 22 26 30 38 244 293-294 336 514 533}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 67 180 395 416 446 448 547}}
    {input 795 cfg {53 338 369 372 396 417 482 532}}
    {input 800 cfg {114 164-165 292 373 397-398 451-452 481 546 548}}
    {input 805 cfg {263 276-277 399 401}}
    {input 810 cfg {11 15 19 23 27 31 35 39 52 133-134 151 400 402 483}}
    {input 815 cfg {9 13 17 21 25 29 33 37 84-85 115-116 198 275 333 339 449 534}}
    {input 820 cfg {69-70 100-101 181 245 340 535}}
    {input 825 cfg {118-119 149 212 295 358 386 549}}
    {input 830 cfg {54-55 86 182 246-247 403 418 516 550}}
    {input 835 cfg {135 150 229 262 324-325 341 484 515}}
    {input 840 cfg {71 166 213 306 343 357 450 470}}
    {input 845 cfg {117 214 231 356 374 471 485 500-501 517}}
    {input 850 cfg {103 167 199 309 438 453 468-469 518 771 775 803 807}}
    {input 855 cfg {230 359 486-487 755 759 770 787 791 802}}
    {input 860 cfg {307 388 643 647 754 786}}
    {input 865 cfg {87 102 183 308 326 387 611 615 627 631 642}}
    {input 870 cfg {310 375 454 519 563 567 579 583 595 599 626 659 663 691 695 707 711 723 727 739 743}}
    {input 875 cfg {278 389 404 455 502 551 578 610 658 675 679 706 738}}
    {input 880 cfg {279 421 439 503 562 568 570-571 573-577 580-582 594 600 602-603 605-609 612-614 674 690 696 698-699 701-705 708-710 722 728 730-731 733-737 740-742 760 762-763 765-769 772-774 792 794-795 797-801 804-806}}
    {input 885 cfg {215 552 554-555 557-561 564-566 584 586-587 589-593 596-598 632 634-635 637-641 644-646 680 682-683 685-689 692-694 712 714-715 717-721 724-726 744 746-747 749-753 756-758 761 764 776 778-779 781-785 788-790 793 796}}
    {input 890 cfg {342 405 420 616 618-619 621-625 628-630 633 636 745 748 777 780}}
    {input 895 cfg {391 419 617 620 648 650-651 653-657 660-662}}
    {input 900 cfg {327 569 572 601 604 649 652 664 666-667 669-673 676-678 697 700 729 732}}
    {input 905 cfg {406 553 556 585 588 665 668 681 684 713 716}}
    {input 910 cfg {423}}
    {input 915 cfg {311 390}}
    {input 920 cfg {422}}
    {input 925 cfg {407}}
    {input 940 cfg {0}}
    {output 225 part_flags {48}}
    {output 230 part_flags {21 56}}
    {output 240 part_flags {16 58}}
    {output 245 part_flags {32 37}}
    {output 250 part_flags {24 30 62}}
    {output 255 part_flags {40 46 53}}
    {output 260 part_flags {20 26}}
    {output 265 part_flags {42 52 60}}
    {output 270 part_flags {22 36 50 55}}
    {output 275 part_flags {49 59}}
    {output 280 part_flags {17-18 23 29}}
    {output 285 part_flags {19 27 35 38 45 51 54}}
    {output 290 part_flags {31 34 43 61}}
    {output 295 part_flags {28 33 39 57}}
    {output 300 part_flags {44 47}}
    {output 305 part_flags {25 63}}
    {output 310 part_flags {41}}
    {output 550 part_flags {0}}
    {output 555 part_flags {4}}
    {output 570 part_flags {2 5 7 11-12}}
    {output 580 part_flags {3}}
    {output 585 part_flags {8}}
    {output 590 part_flags {10 13 15}}
    {output 595 part_flags {1 14}}
    {output 600 part_flags {9}}
    {output 610 part_flags {6}}
    {output 1035 part_regs_misses {120 268}}
    {output 1040 part_regs_misses {115 300 492}}
    {output 1045 part_regs_misses {12 76 108 256 332 364 396 460}}
    {output 1050 part_regs_misses {0 44 64 77 88 128 140 172 192 204 236 262-263 265 320 326-327 333 384 397 416 428 448}}
    {output 1055 part_regs_misses {2 5-7 13 18 24 27 32 38-39 45 66 69-71 91 96 101 103 105 109 133-135 141 155 160 197-199 205 219 224 233 237 261 270-271 274 288 293-295 297 322 325 338 347 352 357-359 361 365 389-391 393 398 402 405 411 422-423 429 443 450 453-455 461 466 475 480 485 487}}
    {output 1060 part_regs_misses {9 11 14-15 22 34 37 46-47 50 56 59 73 75 78-79 82-83 102 104 110 114 117 123 130 142-143 146 152 162 165-167 173 175 178 184 187 194 206-207 210 216 229-231 238 242 245 248 251 258 267 269 272 278 280 301-303 306 329 331 334-335 342 344 354 360 366 369-370 373 376 379 386 392 395 406 408 418 421 430-431 434 440 457 459 462-463 470 472 489 494-495 498 501 504}}
    {output 1065 part_regs_misses {4 8 19 21 41 43 54 68 72 85-86 98 107 111 118 136-137 139 149-150 169 171 174 182 200-201 203 213-214 226 232 235 239 246 260 275 277 283 290 299 304 307 309-310 312 315 324 328 341 356 363 367 374 388 399 403 425 427 437-438 452 456 469 482 486 488 491 493 502 507}}
    {output 1070 part_regs_misses {16 23 28 30 36 40 51 53 62 80 87 92 94 100 126 132 144 147-148 151 156 158 164 168 179 181 196 208 211 215 220 222 228 243 264 279 284-286 292 296 317-318 336-337 339-340 343 348 350 368 371 382 400 404 414 420 424 435 464 467-468 471 476 478 484}}
    {output 1075 part_regs_misses {10 20 29 48 52 55 60 74 84 93 112 116 124 138 157 176 180 183 188 190 202 212 221 240 244 252 254 257 266 276 282 311 316 321 330 349 372 380 385 407 412-413 432 436 439 444 446 449 458 477 496 499-500 508-510}}
    {output 1080 part_regs_misses {3 17 26 31 42 58 61 65 67 81 90 95 119 122 125 129 131 145 154 159 163 170 186 189 193 195 209 218 223 247 253 273 287 298 308 314 323 346 351 375 378 381 387 401 410 415 417 419 426 442 445 451 465 474 479 503 506}}
    {output 1085 part_regs_misses {1 25 33 35 49 63 89 97 99 113 127 153 161 177 191 217 225 227 241 250 255 259 289 291 305 319 345 353 355 383 394 409 433 441 447 473 481 483 497 505 511}}
    {output 1090 part_regs_misses {57 106 121 185 234 249 362 377 490}}
    {output 1095 part_regs_misses {281 313}}
    {output 995 part_regs_occupancy {30}}
    {output 1000 part_regs_occupancy {24 45 99 116 196 232}}
    {output 1005 part_regs_occupancy {18-19 130 132 161 168}}
    {output 1010 part_regs_occupancy {1 5 33 35 61 68 109 117 119 129 137 149 152 164 173 184 189 199 213 233 248}}
    {output 1015 part_regs_occupancy {0 12-13 17 23 40 48 51 55 62 65-66 85 113 118 125 136 144 181 195 200 212 227 234 247 253}}
    {output 1020 part_regs_occupancy {2 8-9 29 36-37 42 52 56 69 73 83 88 133-134 148 160 165 178 180 183 193 197 201-202 204-205 208 216 226 228 231 237 244}}
    {output 1025 part_regs_occupancy {14 21 25 41 44 46 49 57 64 72 86 89 97 114 121 140 145-146 150 156 162 176-177 187-188 194 215 217 221 225 229 241 249}}
    {output 1030 part_regs_occupancy {7 16 27 43 50 74 76-78 81 92 105 138-139 141 155 166 171 198 219 223 242 245 252}}
    {output 1035 part_regs_occupancy {3-4 22 26 38 53 58-59 71 75 82 84 90 98 101 104 107 122 128 131 135 151 154 169 186 206 209 214 218 220 236 238 243}}
    {output 1040 part_regs_occupancy {10-11 34 39 54 67 96 103 106 115 120 126 147 153 158 179 182 203 210 230 246 250 254}}
    {output 1045 part_regs_occupancy {20 28 32 47 60 70 87 93 100 102 123 157 163 172 185 222 240}}
    {output 1050 part_regs_occupancy {6 15 80 91 94 167 170 211 235 251}}
    {output 1055 part_regs_occupancy {31 63 108 110 174 192 224}}
    {output 1060 part_regs_occupancy {79 111-112 124 142 190 207 239}}
    {output 1065 part_regs_occupancy {95 127 159 191}}
    {output 1070 part_regs_occupancy {143}}
    {output 1075 part_regs_occupancy {255}}
    {output 1080 part_regs_occupancy {175}}
    {output 1040 part_regs_selectors {82-83 85}}
    {output 1045 part_regs_selectors {5 25 32 55 65 125 132-133 152}}
    {output 1050 part_regs_selectors {2 6-7 20 22 26-27 33 53 75 86-87 102 106-107 122 142 146}}
    {output 1055 part_regs_selectors {3 12 16-17 21 23-24 36-37 42-43 45-46 57 62-63 66-67 72 77 88 92-93 95-97 101 103 105 108 112-113 115-117 121 123-124 126-127 135 143 145 147 153 155}}
    {output 1060 part_regs_selectors {8 13 15 28 35 38 40 47-48 51-52 56 60 68 73 76 81 90 98 100 104 118 120 128 136-138 141 148 150-151 156-158}}
    {output 1065 part_regs_selectors {1 4 9 11 14 18 29 31 34 39 41 44 49 58 61 64 70 78 80 84 89 91 94 99 109 111 114 119 129 131 144 149 154}}
    {output 1070 part_regs_selectors {0 10 19 54 59 69 71 74 79 110 134 139-140 159}}
    {output 1075 part_regs_selectors {30 50 130}}
    {input 265 pipe_part_update_p3 {4}}
    {input 270 pipe_part_update_p3 {3 5}}
    {input 280 pipe_part_update_p3 {2}}
    {input 540 pipe_part_update_p3 {18}}
    {input 555 pipe_part_update_p3 {19}}
    {input 560 pipe_part_update_p3 {20}}
    {input 570 pipe_part_update_p3 {17}}
    {input 745 pipe_part_update_p3 {6}}
    {input 780 pipe_part_update_p3 {1}}
    {input 880 pipe_part_update_p3 {9}}
    {input 885 pipe_part_update_p3 {10}}
    {input 890 pipe_part_update_p3 {11}}
    {input 895 pipe_part_update_p3 {7-8}}
    {input 900 pipe_part_update_p3 {0}}
    {input 1005 pipe_part_update_p3 {21}}
    {input 1090 pipe_part_update_p3 {16}}
    {input 1110 pipe_part_update_p3 {14}}
    {input 1120 pipe_part_update_p3 {15}}
    {input 1140 pipe_part_update_p3 {12-13}}
  }
  sfl_predictor {
    {input 610 cfg_live {66}}
    {input 635 cfg_live {68}}
    {input 665 cfg_live {65}}
    {input 670 cfg_live {64}}
    {input 685 cfg_live {70}}
    {input 695 cfg_live {67}}
    {input 715 cfg_live {69}}
    {input 855 cfg_live {32-33 48 50-51 56}}
    {input 860 cfg_live {35 38 40-41 43 46 49 57-58}}
    {input 865 cfg_live {59}}
    {input 885 cfg_live {34 37 52-53 60-61}}
    {input 890 cfg_live {16 19 36 39 42 54-55 62-63}}
    {input 895 cfg_live {0-1 3 6 8-9 11 17-18 24-27 44-45 47}}
    {input 900 cfg_live {14}}
    {input 920 cfg_live {21 29}}
    {input 925 cfg_live {2 4-5 10 13 20 22-23 28 31}}
    {input 930 cfg_live {7 12 15 30}}
    {input 935 maint_pred_flush {2}}
    {input 965 maint_pred_flush {0-1}}
    {input 950 pipe_pred_lookup_p1 {4-6}}
    {input 960 pipe_pred_lookup_p1 {0-3}}
    {input 995 pipe_pred_lookup_p1 {7}}
    {input 1270 pipe_pred_lookup_p1 {8}}
    {input 1295 pipe_pred_lookup_p1 {9-10}}
    {output 1010 pred_err_event {28 33}}
    {output 1015 pred_err_event {34}}
    {output 1025 pred_err_event {26 29 31 36}}
    {output 1035 pred_err_event {32 35}}
    {output 1055 pred_err_event {30}}
    {output 1070 pred_err_event {12-16 20 27}}
    {output 1075 pred_err_event {22-23 25}}
    {output 1080 pred_err_event {1}}
    {output 1085 pred_err_event {17}}
    {output 1090 pred_err_event {10 19 21 38-67 70 72-73 76-78}}
    {output 1095 pred_err_event {11 18 24 68-69 71 74-75}}
    {output 1110 pred_err_event {0 37}}
    {output 1585 pred_err_event {82}}
    {output 1600 pred_err_event {83}}
    {output 1690 pred_err_event {80}}
    {output 1695 pred_err_event {4}}
    {output 1700 pred_err_event {81}}
    {output 1715 pred_err_event {79}}
    {output 1720 pred_err_event {6 9}}
    {output 1755 pred_err_event {2-3 5}}
    {output 1780 pred_err_event {7-8}}
    {output 960 pred_init_done {}}
    {output 990 pred_maint_flush_done {}}
    {output 560 pred_pipe_row_p2 {0}}
    {output 575 pred_pipe_row_p2 {1-2}}
    {output 580 pred_pipe_row_p2 {7}}
    {output 585 pred_pipe_row_p2 {8-9}}
    {output 625 pred_pipe_row_p2 {3-6}}
    {output 780 pred_pipe_row_p2 {12}}
    {output 830 pred_pipe_row_p2 {11}}
    {output 850 pred_pipe_row_p2 {10}}
    {output 855 pred_pipe_row_p2 {13}}
    {output 1005 pred_sampler_train_ready {}}
    {output 1260 pred_srrip_force {}}
    {input 1360 regs_pred_force_clear {}}
    {input 1050 sampler_pred_train {18}}
    {input 1085 sampler_pred_train {7-12}}
    {input 1105 sampler_pred_train {13}}
    {input 1110 sampler_pred_train {17}}
    {input 1135 sampler_pred_train {14 16}}
    {input 1190 sampler_pred_train {0-6}}
    {input 1195 sampler_pred_train {15}}
  }
  sfl_regs {
    {input 890 err_regs_status {69}}
    {input 910 err_regs_status {53}}
    {input 915 err_regs_status {127}}
    {input 920 err_regs_status {112}}
    {input 925 err_regs_status {113}}
    {input 930 err_regs_status {115}}
    {input 935 err_regs_status {121}}
    {input 940 err_regs_status {80 86 95 114}}
    {input 945 err_regs_status {62 125}}
    {input 950 err_regs_status {1 32 70 73}}
    {input 955 err_regs_status {13 34 45 68 72 78 93 128}}
    {input 960 err_regs_status {54-55 57 81 109}}
    {input 965 err_regs_status {27 36 44 49 56 75 89 108 116}}
    {input 970 err_regs_status {8 10-11 26 35 39 43 51-52 58 96 99 101 110}}
    {input 975 err_regs_status {15 30 37 47 63 65 74 76-77 91 94 102 104 119}}
    {input 980 err_regs_status {5 14 16-19 21 24 33 46 48 61 66 84-85 88 90 105 107 122-124 126}}
    {input 985 err_regs_status {0 2 4 6-7 20 22-23 25 50 59 64 71 79 98 103 111 120 130}}
    {input 990 err_regs_status {3 9 31 67 82 87 100 106 117}}
    {input 995 err_regs_status {60 118}}
    {input 1000 err_regs_status {29 40 83 92 129}}
    {input 1005 err_regs_status {28 41-42 97}}
    {input 1010 err_regs_status {38}}
    {input 1015 err_regs_status {12}}
    {input -5 maint_status {39}}
    {input 875 maint_status {16 23}}
    {input 880 maint_status {7 15 17 27}}
    {input 885 maint_status {3}}
    {input 890 maint_status {14}}
    {input 895 maint_status {4 6 8 13}}
    {input 900 maint_status {5 9}}
    {input 905 maint_status {12}}
    {input 910 maint_status {10-11 32}}
    {input 915 maint_status {22 28}}
    {input 920 maint_status {2}}
    {input 930 maint_status {18 21 24}}
    {input 935 maint_status {30}}
    {input 940 maint_status {19 26 37}}
    {input 945 maint_status {20 29}}
    {input 950 maint_status {31}}
    {input 955 maint_status {0 25}}
    {input 960 maint_status {33 36}}
    {input 975 maint_status {1 34}}
    {input 980 maint_status {38}}
    {input 985 maint_status {35}}
    {input 1000 maint_status {40}}
    {input 885 part_regs_misses {313}}
    {input 890 part_regs_misses {121 281}}
    {input 895 part_regs_misses {25 33 49 57 63 89 97 99 106 113 127 153 161 177 185 191 217 225 227 234 241 249 255 289 291 305 345 353 355 362 377 383 394 409 433 441 447 473 481 483 490 497 505 511}}
    {input 900 part_regs_misses {1 3 17 26 31 35 42 58 61 65 67 81 90 95 119 122 125 129 131 145 154 159 163 170 186 189 193 195 209 218 223 247 250 253 259 273 287 298 308 319 323 351 375 378 381 387 401 415 417 419 426 442 451 465 479 506}}
    {input 905 part_regs_misses {10 29 48 52 55 60 74 93 112 116 124 138 157 176 180 183 188 190 202 221 240 244 252 257 266 276 282 311 314 316 321 330 346 349 372 380 385 407 410 413 432 436 444-446 449 458 474 477 496 499 503 508}}
    {input 910 part_regs_misses {16 20 23 28 30 36 40 51 62 80 84 87 92 126 144 148 151 156 158 164 168 179 181 208 211-212 215 220 222 228 254 279 284-285 296 317-318 336-337 339-340 343 348 368 382 400 404 412 414 420 424 435 439 464 467-468 471 476 478 484 500 509-510}}
    {input 915 part_regs_misses {4 8 19 21 41 43 53-54 68 72 85 94 98 100 107 111 118 132 136-137 147 149 169 171 182 196 200 213 226 232 235 239 243 246 260 264 277 286 292 304 307 309-310 315 324 328 341 350 356 363 367 371 374 388 403 425 427 437-438 452 456 469 482 486 488 491 502 507}}
    {input 920 part_regs_misses {9 11 14-15 22 34 46-47 50 56 73 75 78-79 86 104 110 114 117 123 139 142-143 150 162 165-166 174-175 178 184 201 203 206-207 214 230-231 238 242 245 248 251 258 267 269 272 275 278 280 283 290 299 301-303 306 312 329 331 342 354 360 366 370 376 386 392 395 399 406 418 430-431 434 440 457 459 470 489 493-495 498 501 504}}
    {input 925 part_regs_misses {2 5-6 18 24 27 32 37-39 45 59 66 69 82-83 91 96 101-103 105 109 130 133-135 141 146 152 155 160 167 173 187 194 197-199 205 210 216 219 224 229 233 237 270-271 274 293-295 297 322 334-335 338 344 347 352 357-359 361 369 373 379 389-391 398 402 405 408 411 421-423 429 443 450 453-454 462-463 466 472 475 480 485 487}}
    {input 930 part_regs_misses {0 7 13 44 64 70-71 77 128 140 172 192 204 236 261-263 265 288 325-327 333 365 393 397 416 428 455 461}}
    {input 935 part_regs_misses {12 76 88 108 256 320 332 364 384 396 448 460}}
    {input 940 part_regs_misses {115 300 492}}
    {input 945 part_regs_misses {120 268}}
    {input 900 part_regs_occupancy {175}}
    {input 905 part_regs_occupancy {255}}
    {input 910 part_regs_occupancy {143}}
    {input 915 part_regs_occupancy {95 127 159 191}}
    {input 920 part_regs_occupancy {79 111 124 142 190 207 239}}
    {input 925 part_regs_occupancy {31 63 108 110 112 174}}
    {input 930 part_regs_occupancy {6 15 80 91 94 167 170 192 211 224 251}}
    {input 935 part_regs_occupancy {20 28 60 87 100 123 157 163 172 222 235 240}}
    {input 940 part_regs_occupancy {10 32 34 39 47 54 67 70 93 96 102-103 106 115 120 126 147 153 158 179 182 185 203 230 246 250 254}}
    {input 945 part_regs_occupancy {3-4 11 26 58-59 75 82 90 98 101 104 128 135 151 154 186 209-210 218 220 236 238 243}}
    {input 950 part_regs_occupancy {7 22 27 38 43 50 53 71 74 76-78 84 105 107 122 131 138-139 166 169 171 198 206 214 219 223 245}}
    {input 955 part_regs_occupancy {14 16 21 25 41 46 49 57 64 72 81 89 92 97 114 121 141 145-146 150 155-156 162 176 187-188 194 217 221 225 241-242 249 252}}
    {input 960 part_regs_occupancy {2 8-9 29 36-37 44 52 69 73 83 86 88 133-134 140 148 160 165 177-178 180 183 193 197 201-202 204 208 215-216 226 228-229 231 237 244}}
    {input 965 part_regs_occupancy {12-13 17 23 40 42 48 51 55-56 62 65-66 85 113 118 125 136 181 195 200 205 212 227 234 247}}
    {input 970 part_regs_occupancy {0-1 5 33 35 61 68 109 117 129 137 144 149 184 189 199 213 233 248 253}}
    {input 975 part_regs_occupancy {18-19 119 130 132 152 161 164 168 173}}
    {input 980 part_regs_occupancy {24 99 116 196 232}}
    {input 985 part_regs_occupancy {30 45}}
    {input 905 part_regs_selectors {50}}
    {input 910 part_regs_selectors {0 10 19 30 59 69 71 79 110 130 134 140 159}}
    {input 915 part_regs_selectors {1 9 11 14 29 31 34 39 41 44 49 54 61 64 70 74 80 84 89 91 94 99 111 114 119 129 131 139 144 149 154}}
    {input 920 part_regs_selectors {4 8 13 15 18 28 38 40 47-48 52 58 60 68 76 78 81 90 98 104 109 118 120 128 137-138 141 148 151 156-158}}
    {input 925 part_regs_selectors {3 12 16-17 23-24 35-37 42-43 46 51 56-57 63 67 72-73 77 88 92-93 95-97 100 103 108 113 115-116 121 123-124 126 135-136 143 145 150 153 155}}
    {input 930 part_regs_selectors {2 6-7 20-22 26-27 33 45 53 62 66 86-87 101-102 105-107 112 117 122 127 142 146-147}}
    {input 935 part_regs_selectors {5 25 32 65 75 132-133 152}}
    {input 940 part_regs_selectors {55 82-83 85 125}}
    {input 975 pipe_regs_commit_ack {}}
    {input 720 pred_srrip_force {}}
    {output 1040 regs_cfg {0}}
    {output 1055 regs_cfg {407}}
    {output 1060 regs_cfg {422}}
    {output 1065 regs_cfg {311}}
    {output 1070 regs_cfg {390 423}}
    {output 1075 regs_cfg {406 553 556 665 668 681 684 713 716}}
    {output 1080 regs_cfg {569 572 585 588 601 604 649 652 664 666-667 669-673 676-678 697 700 729 732}}
    {output 1085 regs_cfg {327 617 620 648 650-651 653-657 660-662}}
    {output 1090 regs_cfg {342 391 405 419-420 628 633 636}}
    {output 1095 regs_cfg {215 552 554-555 557-561 564-566 584 586-587 589-593 596-598 616 618-619 621-625 629-630 632 634-635 637-641 644-646 680 682-683 685-689 692-694 712 714-715 717-721 724-726 744-753 756-758 761 764 776-785 788-790 793 796}}
    {output 1100 regs_cfg {439 503 568 570-571 573-577 580-582 600 602-603 605-609 612-614 674 696 698-699 701-705 708-710 728 730-731 733-737 740-742 760 762-763 765-769 772-774 792 794-795 797-801 804-806}}
    {output 1105 regs_cfg {278-279 389 404 421 455 502 562 578 594 658 675 679 690 706 722 738}}
    {output 1110 regs_cfg {310 375 519 551 563 567 595 599 610 626 659 663 691 695 723 727}}
    {output 1115 regs_cfg {102 308 326 387 454 579 583 611 615 627 631 642 707 711 739 743}}
    {output 1120 regs_cfg {87 183 388 643 647 754 786}}
    {output 1125 regs_cfg {230 307 359 487 755 759 770 787 791 802}}
    {output 1130 regs_cfg {103 167 199 453 469 486 518 771 775 803 807}}
    {output 1135 regs_cfg {117 231 309 356 374 438 468 471 485 500-501 517}}
    {output 1140 regs_cfg {71 166 213-214 306 343 357 450 470}}
    {output 1145 regs_cfg {229 262 324-325 341 484 515}}
    {output 1150 regs_cfg {54-55 86 135 150 246-247 403}}
    {output 1155 regs_cfg {119 149 182 212 295 358 386 418 516 549-550}}
    {output 1160 regs_cfg {70 100-101 118 181 245 535}}
    {output 1165 regs_cfg {9 13 17 21 25 29 33 37 69 84-85 115-116 198 275 333 339-340 449 534}}
    {output 1170 regs_cfg {11 15 19 23 27 31 35 39 52 133-134 151 402 483}}
    {output 1175 regs_cfg {263 277 399-401}}
    {output 1180 regs_cfg {114 164-165 276 373 397-398 451-452 481 546 548}}
    {output 1185 regs_cfg {53 292 338 369 372 396 482 532}}
    {output 1190 regs_cfg {8 12 16 20 24 28 32 36 67 180 395 416-417 446 448 547}}
    {output 1195 regs_cfg {10 14 18 22 26 30 34 38 244 293-294 336 514 533}}
    {output 1200 regs_cfg {68 228 335 337 355 432 443 467}}
    {output 1205 regs_cfg {98-99 132 203 243 274 334 394 447 461 493 496 499 539}}
    {output 1210 regs_cfg {194 196-197 261 384-385 393 445 465 494 498}}
    {output 1215 regs_cfg {113 195 222 260 371 392 410 442 459 463 480}}
    {output 1220 regs_cfg {175 211 268 272 301 323 429 441 444 462 466 477 479}}
    {output 1225 regs_cfg {97 109-112 131 192-193 205 209-210 255 273 291 317 368 370 408-409 413 415 431 460 464 497 525 531}}
    {output 1230 regs_cfg {93 96 106 108 126 130 207-208 290 414 430 436 495 512}}
    {output 1235 regs_cfg {105 206 219 223 242 269-271 285-287 318 433 511 520-521 527}}
    {output 1240 regs_cfg {104 125 128 139 144-148 187 191 204 227 237 241 253-254 303-305 316 322 348 352 354 476 513 522 524 526 529 538 540}}
    {output 1245 regs_cfg {94 129 143 173 179 236 239 259 267 288 315 321 328 353 376 411 435 440 458 478 528 530}}
    {output 1250 regs_cfg {7 43 63 81 83 92 107 122 127 177-178 220 224 238 240 256-257 299 302 329 332 351 377 412 434 457 473 536-537}}
    {output 1255 regs_cfg {123 190 218 221 225-226 234 298 330 378-380 437 490}}
    {output 1260 regs_cfg {66 124 140-142 163 174 188 202 217 347 349 381 383 491}}
    {output 1265 regs_cfg {65 80 82 90 162 186 216 319 382 474-475 523 543 545}}
    {output 1270 regs_cfg {6 88-89 120-121 176 184-185 235 289 296 320 350 363}}
    {output 1275 regs_cfg {60 62 64 95 252 258 297 300 331 456 541}}
    {output 1280 regs_cfg {61 91 168-170 172 233 265-266 283 346 472 489 492 544}}
    {output 1285 regs_cfg {160-161 189 281 284 345 365 488}}
    {output 1290 regs_cfg {56 58 73 77 79 138 200 282 313 344 362 366-367 426 542}}
    {output 1295 regs_cfg {45-47 57 72 76 137 201 314 361 427}}
    {output 1300 regs_cfg {5 50 59 158 425}}
    {output 1305 regs_cfg {42 48-49 51 154-156 232 264 424 506}}
    {output 1310 regs_cfg {40 153 171 250-251 364 510}}
    {output 1315 regs_cfg {75 78 152 249 280 428 507}}
    {output 1320 regs_cfg {44 159 312}}
    {output 1325 regs_cfg {74 136 157 248 360}}
    {output 1330 regs_cfg {505}}
    {output 1335 regs_cfg {4 41 504 508-509}}
    {output 1375 regs_cfg {3}}
    {output 1730 regs_cfg {1-2}}
    {output 1050 regs_cfg_live {7 12 15}}
    {output 1055 regs_cfg_live {4-5 10 13 22-23 28 30-31}}
    {output 1060 regs_cfg_live {2 20-21 29}}
    {output 1080 regs_cfg_live {14}}
    {output 1085 regs_cfg_live {0-1 3 6 8-9 11 17-18 25-27 44-45 47}}
    {output 1090 regs_cfg_live {16 19 24 36 39 54 62}}
    {output 1095 regs_cfg_live {34 37 42 52-53 55 60-61 63}}
    {output 1120 regs_cfg_live {38 40 43 46 57-59}}
    {output 1125 regs_cfg_live {32-33 35 41 48-51 56}}
    {output 1265 regs_cfg_live {69}}
    {output 1290 regs_cfg_live {67}}
    {output 1295 regs_cfg_live {70}}
    {output 1310 regs_cfg_live {64}}
    {output 1315 regs_cfg_live {65}}
    {output 1345 regs_cfg_live {68}}
    {output 1370 regs_cfg_live {66}}
    {output 740 regs_err_ctrl {18 20}}
    {output 775 regs_err_ctrl {16}}
    {output 780 regs_err_ctrl {21}}
    {output 805 regs_err_ctrl {27}}
    {output 810 regs_err_ctrl {19 25}}
    {output 815 regs_err_ctrl {23-24 30}}
    {output 825 regs_err_ctrl {22 26}}
    {output 845 regs_err_ctrl {29}}
    {output 860 regs_err_ctrl {28}}
    {output 865 regs_err_ctrl {14}}
    {output 915 regs_err_ctrl {15}}
    {output 990 regs_err_ctrl {0}}
    {output 1135 regs_err_ctrl {3}}
    {output 1140 regs_err_ctrl {1 10 13}}
    {output 1145 regs_err_ctrl {6 8}}
    {output 1150 regs_err_ctrl {2 4 9}}
    {output 1165 regs_err_ctrl {11-12}}
    {output 1180 regs_err_ctrl {17}}
    {output 1185 regs_err_ctrl {5 7}}
    {output 545 regs_maint_cmd {1}}
    {output 565 regs_maint_cmd {3}}
    {output 570 regs_maint_cmd {0}}
    {output 590 regs_maint_cmd {2}}
    {output 760 regs_maint_cmd {64}}
    {output 905 regs_maint_cmd {62}}
    {output 915 regs_maint_cmd {63}}
    {output 920 regs_maint_cmd {60-61}}
    {output 955 regs_maint_cmd {33 41 47 49}}
    {output 960 regs_maint_cmd {18-32 34-40 42-46 48 50-59}}
    {output 965 regs_maint_cmd {4-5}}
    {output 975 regs_maint_cmd {10 17}}
    {output 980 regs_maint_cmd {11-15}}
    {output 985 regs_maint_cmd {16}}
    {output 1170 regs_maint_cmd {9}}
    {output 1180 regs_maint_cmd {7-8}}
    {output 1185 regs_maint_cmd {6}}
    {output 1575 regs_pipe_commit_req {}}
    {output 620 regs_pred_force_clear {}}
  }
  sfl_sampler {
    {input 875 maint_sampler_rotate {}}
    {input 880 pipe_sampler_access_p3 {52}}
    {input 905 pipe_sampler_access_p3 {45 51}}
    {input 930 pipe_sampler_access_p3 {46}}
    {input 995 pipe_sampler_access_p3 {11-16 19-34}}
    {input 1000 pipe_sampler_access_p3 {17-18}}
    {input 1015 pipe_sampler_access_p3 {4-6 9-10}}
    {input 1025 pipe_sampler_access_p3 {0-3}}
    {input 1030 pipe_sampler_access_p3 {7}}
    {input 1060 pipe_sampler_access_p3 {38 42}}
    {input 1065 pipe_sampler_access_p3 {36-37 39-41 43-44}}
    {input 1070 pipe_sampler_access_p3 {35}}
    {input 1075 pipe_sampler_access_p3 {49-50}}
    {input 1080 pipe_sampler_access_p3 {48}}
    {input 1085 pipe_sampler_access_p3 {47}}
    {input 1115 pipe_sampler_access_p3 {8}}
    {input 1710 pipe_sampler_access_p3 {53}}
    {input 975 pred_sampler_train_ready {}}
    {output 965 sampler_init_done {}}
    {output 785 sampler_pred_train {15}}
    {output 790 sampler_pred_train {0-6}}
    {output 845 sampler_pred_train {14 16}}
    {output 875 sampler_pred_train {13 17}}
    {output 900 sampler_pred_train {7-12}}
    {output 930 sampler_pred_train {18}}
  }
  sfl_stash_rsp {
    {input 250 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4 41 504 508-509}}
    {input 650 cfg {505}}
    {input 655 cfg {74 136 157 248 360}}
    {input 660 cfg {44 159}}
    {input 665 cfg {75 78 249 312 428}}
    {input 670 cfg {152-153 250-251 280 364 507 510}}
    {input 675 cfg {40 42 48-49 51 154-156 171 232 264 424 506}}
    {input 680 cfg {5 50 59 425}}
    {input 685 cfg {45-46 57 72 76 137 158 314 361 427}}
    {input 690 cfg {47 56 58 73 79 138 200-201 282 344 366-367 426 542}}
    {input 695 cfg {77 160-161 189 281 284 313 345 362 365}}
    {input 700 cfg {91 168-170 172 233 266 283 346 472 488-489 492}}
    {input 705 cfg {60-61 64 95 258 265 297 300 456 541 544}}
    {input 710 cfg {6 62 88 120 176 185 235 252 289 296 320 331 363}}
    {input 715 cfg {65 82 89-90 121 162 184 350 382 475 523 543 545}}
    {input 720 cfg {66 80 124 140-142 163 174 186 188 202 216-217 319 347 349 381 383 474 491}}
    {input 725 cfg {123 190 218 225-226 234 298 378-380 437 490}}
    {input 730 cfg {7 43 63 81 83 92 107 122 127 177 220-221 224 240 256 329-330 332 412 434 457 473}}
    {input 735 cfg {94 129 143 173 178-179 238-239 257 259 299 302 315 321 328 351 353 376-377 411 435 440 458 528 536-537}}
    {input 740 cfg {128 139 145-147 187 191 204 227 236-237 241 253-254 267 288 303-305 316 348 354 476 478 513 522 524 529-530 538 540}}
    {input 745 cfg {104-105 125 144 148 219 223 269-270 285 287 318 322 352 433 511 520 526-527}}
    {input 750 cfg {93 96 106 108 126 130 206-208 242 271 286 414 430 436 495 512 521}}
    {input 755 cfg {97 109-112 192-193 205 209 255 273 290-291 370 408-409 413 415 431 460 464 497 525 531}}
    {input 760 cfg {131 175 210-211 268 272 317 323 368 429 441 444 477 479}}
    {input 765 cfg {113 195 301 392 410 462-463 466 480}}
    {input 770 cfg {194 196 222 260-261 371 384-385 393 442 445 459 465}}
    {input 775 cfg {132 197 203 274 447 461 493-494 496 498-499 539}}
    {input 780 cfg {68 98-99 228 243 334-335 337 355 394 432 443 467}}
    {input 785 cfg {10 14 18 22 26 30 38 244 293-294 336 514 533}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 67 180 395 416 446 448 547}}
    {input 795 cfg {53 338 369 372 396 417 482 532}}
    {input 800 cfg {114 164-165 292 373 397-398 451-452 481 546 548}}
    {input 805 cfg {263 276-277 399 401}}
    {input 810 cfg {11 15 19 23 27 31 35 39 52 133-134 151 400 402 483}}
    {input 815 cfg {9 13 17 21 25 29 33 37 84-85 115-116 198 275 333 339 449 534}}
    {input 820 cfg {69-70 100-101 181 245 340 535}}
    {input 825 cfg {118-119 149 212 295 358 386 549}}
    {input 830 cfg {54-55 86 182 246-247 403 418 516 550}}
    {input 835 cfg {135 150 229 262 324-325 341 484 515}}
    {input 840 cfg {71 166 213 306 343 357 450 470}}
    {input 845 cfg {117 214 231 356 374 471 485 500-501 517}}
    {input 850 cfg {103 167 199 309 438 453 468-469 518 771 775 803 807}}
    {input 855 cfg {230 359 486-487 755 759 770 787 791 802}}
    {input 860 cfg {307 388 643 647 754 786}}
    {input 865 cfg {87 102 183 308 326 387 611 615 627 631 642}}
    {input 870 cfg {310 375 454 519 563 567 579 583 595 599 626 659 663 691 695 707 711 723 727 739 743}}
    {input 875 cfg {278 389 404 455 502 551 578 610 658 675 679 706 738}}
    {input 880 cfg {279 421 439 503 562 568 570-571 573-577 580-582 594 600 602-603 605-609 612-614 674 690 696 698-699 701-705 708-710 722 728 730-731 733-737 740-742 760 762-763 765-769 772-774 792 794-795 797-801 804-806}}
    {input 885 cfg {215 552 554-555 557-561 564-566 584 586-587 589-593 596-598 632 634-635 637-641 644-646 680 682-683 685-689 692-694 712 714-715 717-721 724-726 744 746-747 749-753 756-758 761 764 776 778-779 781-785 788-790 793 796}}
    {input 890 cfg {342 405 420 616 618-619 621-625 628-630 633 636 745 748 777 780}}
    {input 895 cfg {391 419 617 620 648 650-651 653-657 660-662}}
    {input 900 cfg {327 569 572 601 604 649 652 664 666-667 669-673 676-678 697 700 729 732}}
    {input 905 cfg {406 553 556 585 588 665 668 681 684 713 716}}
    {input 910 cfg {423}}
    {input 915 cfg {311 390}}
    {input 920 cfg {422}}
    {input 925 cfg {407}}
    {input 940 cfg {0}}
    {input 1030 data_rsp_push_p5 {520-532}}
    {input 1095 data_rsp_push_p5 {533}}
    {input 1470 data_rsp_push_p5 {478}}
    {input 1475 data_rsp_push_p5 {7}}
    {input 1480 data_rsp_push_p5 {513 515}}
    {input 1485 data_rsp_push_p5 {311 319 460 475 486 514}}
    {input 1490 data_rsp_push_p5 {6 266 270 273 402 406 414 453}}
    {input 1495 data_rsp_push_p5 {2 251 265 268-269 271-272 280 288 295 303 320 393 396 400-401 403 449 467 473 477 492 496 502 504}}
    {input 1500 data_rsp_push_p5 {201 392 394 397-399 408 450-452 454 465 468 472 476 485 488-489 497 501 505 509 516-519}}
    {input 1505 data_rsp_push_p5 {202 204-205 241 249-250 257 260-262 267 274 289 300 304 306 463 470 511}}
    {input 1510 data_rsp_push_p5 {207-209 243 258 298 302 326 405 407 409 411 415 418 421-422 431 434 439 441 443 447}}
    {input 1515 data_rsp_push_p5 {0 200 206 210 218-219 224 259 305 327 395 424 455 474 493 510}}
    {input 1520 data_rsp_push_p5 {3 139 149 184 195 225 264 307-310 313-315 317-318 404 410 412-413 416-417 457 464 482 490 498 506}}
    {input 1525 data_rsp_push_p5 {8-10 12 14-15 68 73-74 76 79-80 82 125 136-138 140-142 144-146 229 254-255 316 389 419-420 425-426 428 440 459 512}}
    {input 1530 data_rsp_push_p5 {13 16-18 67 69-70 77-78 81 91-93 121 123-124 143 164 203 212 222 227 235 237 242 244-247 252-253 256 329 340 386 388 390 436-438 442 444 446 448 461 471 479-481 483-484 487 491 494-495 499 503 507}}
    {input 1535 data_rsp_push_p5 {1 4 71-72 94 103 109 118 153 157 168 185 199 217 248 263 330 333-334 363 371 433 445 462 466 469 500 508}}
    {input 1540 data_rsp_push_p5 {11 19 22 24 31 34-35 37 48 58 60-63 85-88 90 97 100-102 112 116-117 119 122 128 131-134 152 176 211 213-216 220-221 223 226 228 230-234 236 238-240 277-279 282-287 292-294 297 299 301 323-325 332 335-337 353 355 379 385 387 423 427 429-430 432 435 456 458}}
    {input 1545 data_rsp_push_p5 {25 40 56 99 130 156 161 167 169-170 198 275-276 281 290-291 296 312 321-322 328 338-339 344-345 359}}
    {input 1550 data_rsp_push_p5 {5 65-66}}
    {input 1555 data_rsp_push_p5 {84 147-148 154-155 162 183 186-188 361}}
    {input 1560 data_rsp_push_p5 {150-151 163 173 177-182 192-194 196-197 346-349 362 364 377-378 380}}
    {input 1565 data_rsp_push_p5 {38-39 43 47 111 127 165-166 171-172}}
    {input 1570 data_rsp_push_p5 {20-21 23 26-30 32-33 36 41-42 44-46 49-50 52-55 57 59 64 174 190-191 331 342-343 351 357-358 366-369 374 384 391}}
    {input 1575 data_rsp_push_p5 {51 75 83 96 126 129 158-160 175 341 350 352 354 356 360 365 370 372-373 375-376 381-383}}
    {input 1580 data_rsp_push_p5 {89 98 104 110 120 135 189}}
    {input 1585 data_rsp_push_p5 {95}}
    {input 1590 data_rsp_push_p5 {105-108 113-115}}
    {input 880 data_rsp_push_valid_p5 {}}
    {input 955 mshr_rsp_fill_push {533}}
    {input 1015 mshr_rsp_fill_push {0-532}}
    {input 845 mshr_rsp_fill_push_valid {}}
    {input 620 pipe_rsp_opcode_p1 {0-1}}
    {input 630 pipe_rsp_opcode_p1 {2}}
    {input 670 pipe_rsp_partition_p1 {0}}
    {input 705 pipe_rsp_partition_p1 {1}}
    {input 735 pipe_rsp_partition_p1 {2}}
    {input 755 pipe_rsp_partition_p1 {3}}
    {input 1365 pipe_rsp_slot_release_p3 {}}
    {input 1195 pipe_rsp_slot_reserve_p0 {}}
    {output 1040 rsp_err_event {10 19 21-23 25-26 29 31 38-67 70 72-73 76-78}}
    {output 1050 rsp_err_event {12-16 20 68-69 71 74-75}}
    {output 1055 rsp_err_event {24 27 33 37}}
    {output 1070 rsp_err_event {11 17-18 36}}
    {output 1075 rsp_err_event {28 34}}
    {output 1080 rsp_err_event {0}}
    {output 1085 rsp_err_event {30}}
    {output 1100 rsp_err_event {32 35}}
    {output 1120 rsp_err_event {1}}
    {output 1400 rsp_err_event {81}}
    {output 1435 rsp_err_event {82}}
    {output 1440 rsp_err_event {83}}
    {output 1445 rsp_err_event {79}}
    {output 1525 rsp_err_event {80}}
    {output 1530 rsp_err_event {6}}
    {output 1550 rsp_err_event {4}}
    {output 1560 rsp_err_event {9}}
    {output 1585 rsp_err_event {2}}
    {output 1635 rsp_err_event {3 5 7-8}}
    {output 460 rsp_hit_slot_freed {}}
    {output 925 rsp_mshr_fill_freed {}}
    {output 1020 rsp_pipe_partition_p1 {3}}
    {output 1040 rsp_pipe_partition_p1 {2}}
    {output 1070 rsp_pipe_partition_p1 {1}}
    {output 1110 rsp_pipe_partition_p1 {0}}
    {output 1365 rsp_pipe_slot_available {}}
  }
  sfl_tag_pipe {
    {input 250 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4 41 504 508-509}}
    {input 650 cfg {505}}
    {input 655 cfg {74 136 157 248 360}}
    {input 660 cfg {44 159}}
    {input 665 cfg {75 78 249 312 428}}
    {input 670 cfg {152-153 250-251 280 364 507 510}}
    {input 675 cfg {40 42 48-49 51 154-156 171 232 264 424 506}}
    {input 680 cfg {5 50 59 425}}
    {input 685 cfg {45-46 57 72 76 137 158 314 361 427}}
    {input 690 cfg {47 56 58 73 79 138 200-201 282 344 366-367 426 542}}
    {input 695 cfg {77 160-161 189 281 284 313 345 362 365}}
    {input 700 cfg {91 168-170 172 233 266 283 346 472 488-489 492}}
    {input 705 cfg {60-61 64 95 258 265 297 300 456 541 544}}
    {input 710 cfg {6 62 88 120 176 185 235 252 289 296 320 331 363}}
    {input 715 cfg {65 82 89-90 121 162 184 350 382 475 523 543 545}}
    {input 720 cfg {66 80 124 140-142 163 174 186 188 202 216-217 319 347 349 381 383 474 491}}
    {input 725 cfg {123 190 218 225-226 234 298 378-380 437 490}}
    {input 730 cfg {7 43 63 81 83 92 107 122 127 177 220-221 224 240 256 329-330 332 412 434 457 473}}
    {input 735 cfg {94 129 143 173 178-179 238-239 257 259 299 302 315 321 328 351 353 376-377 411 435 440 458 528 536-537}}
    {input 740 cfg {128 139 145-147 187 191 204 227 236-237 241 253-254 267 288 303-305 316 348 354 476 478 513 522 524 529-530 538 540}}
    {input 745 cfg {104-105 125 144 148 219 223 269-270 285 287 318 322 352 433 511 520 526-527}}
    {input 750 cfg {93 96 106 108 126 130 206-208 242 271 286 414 430 436 495 512 521}}
    {input 755 cfg {97 109-112 192-193 205 209 255 273 290-291 370 408-409 413 415 431 460 464 497 525 531}}
    {input 760 cfg {131 175 210-211 268 272 317 323 368 429 441 444 477 479}}
    {input 765 cfg {113 195 301 392 410 462-463 466 480}}
    {input 770 cfg {194 196 222 260-261 371 384-385 393 442 445 459 465}}
    {input 775 cfg {132 197 203 274 447 461 493-494 496 498-499 539}}
    {input 780 cfg {68 98-99 228 243 334-335 337 355 394 432 443 467}}
    {input 785 cfg {10 14 18 22 26 30 38 244 293-294 336 514 533}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 67 180 395 416 446 448 547}}
    {input 795 cfg {53 338 369 372 396 417 482 532}}
    {input 800 cfg {114 164-165 292 373 397-398 451-452 481 546 548}}
    {input 805 cfg {263 276-277 399 401}}
    {input 810 cfg {11 15 19 23 27 31 35 39 52 133-134 151 400 402 483}}
    {input 815 cfg {9 13 17 21 25 29 33 37 84-85 115-116 198 275 333 339 449 534}}
    {input 820 cfg {69-70 100-101 181 245 340 535}}
    {input 825 cfg {118-119 149 212 295 358 386 549}}
    {input 830 cfg {54-55 86 182 246-247 403 418 516 550}}
    {input 835 cfg {135 150 229 262 324-325 341 484 515}}
    {input 840 cfg {71 166 213 306 343 357 450 470}}
    {input 845 cfg {117 214 231 356 374 471 485 500-501 517}}
    {input 850 cfg {103 167 199 309 438 453 468-469 518 771 775 803 807}}
    {input 855 cfg {230 359 486-487 755 759 770 787 791 802}}
    {input 860 cfg {307 388 643 647 754 786}}
    {input 865 cfg {87 102 183 308 326 387 611 615 627 631 642}}
    {input 870 cfg {310 375 454 519 563 567 579 583 595 599 626 659 663 691 695 707 711 723 727 739 743}}
    {input 875 cfg {278 389 404 455 502 551 578 610 658 675 679 706 738}}
    {input 880 cfg {279 421 439 503 562 568 570-571 573-577 580-582 594 600 602-603 605-609 612-614 674 690 696 698-699 701-705 708-710 722 728 730-731 733-737 740-742 760 762-763 765-769 772-774 792 794-795 797-801 804-806}}
    {input 885 cfg {215 552 554-555 557-561 564-566 584 586-587 589-593 596-598 632 634-635 637-641 644-646 680 682-683 685-689 692-694 712 714-715 717-721 724-726 744 746-747 749-753 756-758 761 764 776 778-779 781-785 788-790 793 796}}
    {input 890 cfg {342 405 420 616 618-619 621-625 628-630 633 636 745 748 777 780}}
    {input 895 cfg {391 419 617 620 648 650-651 653-657 660-662}}
    {input 900 cfg {327 569 572 601 604 649 652 664 666-667 669-673 676-678 697 700 729 732}}
    {input 905 cfg {406 553 556 585 588 665 668 681 684 713 716}}
    {input 910 cfg {423}}
    {input 915 cfg {311 390}}
    {input 920 cfg {422}}
    {input 925 cfg {407}}
    {input 940 cfg {0}}
    {input 160 data_pipe_stall_req {}}
    {input 810 ingress_pipe_op_p0 {145}}
    {input 855 ingress_pipe_op_p0 {146}}
    {input 910 ingress_pipe_op_p0 {58}}
    {input 935 ingress_pipe_op_p0 {56}}
    {input 940 ingress_pipe_op_p0 {57}}
    {input 950 ingress_pipe_op_p0 {27}}
    {input 955 ingress_pipe_op_p0 {19}}
    {input 970 ingress_pipe_op_p0 {20-26}}
    {input 975 ingress_pipe_op_p0 {12-18}}
    {input 1005 ingress_pipe_op_p0 {11}}
    {input 1015 ingress_pipe_op_p0 {4-7}}
    {input 1030 ingress_pipe_op_p0 {8-10}}
    {input 1050 ingress_pipe_op_p0 {0-2}}
    {input 1065 ingress_pipe_op_p0 {28-53 139}}
    {input 1070 ingress_pipe_op_p0 {3}}
    {input 1090 ingress_pipe_op_p0 {144}}
    {input 1095 ingress_pipe_op_p0 {54-55 109}}
    {input 1100 ingress_pipe_op_p0 {101}}
    {input 1110 ingress_pipe_op_p0 {143}}
    {input 1115 ingress_pipe_op_p0 {102-108}}
    {input 1120 ingress_pipe_op_p0 {94-100 140}}
    {input 1125 ingress_pipe_op_p0 {142}}
    {input 1145 ingress_pipe_op_p0 {141}}
    {input 1180 ingress_pipe_op_p0 {138}}
    {input 1205 ingress_pipe_op_p0 {110-137}}
    {input 1220 ingress_pipe_op_p0 {69-71 78-81}}
    {input 1230 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {input 1265 ingress_pipe_op_p0 {64}}
    {input 45 ingress_pipe_stall_req {}}
    {input -5 maint_status {39}}
    {input 875 maint_status {16 23}}
    {input 880 maint_status {7 15 17 27}}
    {input 885 maint_status {3}}
    {input 890 maint_status {14}}
    {input 895 maint_status {4 6 8 13}}
    {input 900 maint_status {5 9}}
    {input 905 maint_status {12}}
    {input 910 maint_status {10-11 32}}
    {input 915 maint_status {22 28}}
    {input 920 maint_status {2}}
    {input 930 maint_status {18 21 24}}
    {input 935 maint_status {30}}
    {input 940 maint_status {19 26 37}}
    {input 945 maint_status {20 29}}
    {input 950 maint_status {31}}
    {input 955 maint_status {0 25}}
    {input 960 maint_status {33 36}}
    {input 975 maint_status {1 34}}
    {input 980 maint_status {38}}
    {input 985 maint_status {35}}
    {input 1000 maint_status {40}}
    {input 35 mshr_pipe_free_count {1-2 4-5}}
    {input 50 mshr_pipe_free_count {0}}
    {input 55 mshr_pipe_free_count {6}}
    {input 70 mshr_pipe_free_count {3}}
    {input 870 mshr_pipe_free_index {4}}
    {input 875 mshr_pipe_free_index {5}}
    {input 905 mshr_pipe_free_index {3}}
    {input 935 mshr_pipe_free_index {0}}
    {input 955 mshr_pipe_free_index {2}}
    {input 965 mshr_pipe_free_index {1}}
    {input 1020 mshr_pipe_join_ok_p3 {}}
    {input 1420 mshr_pipe_lookup_p1 {7}}
    {input 1425 mshr_pipe_lookup_p1 {4 8-10}}
    {input 1430 mshr_pipe_lookup_p1 {0 5 13 15}}
    {input 1435 mshr_pipe_lookup_p1 {2 11}}
    {input 1440 mshr_pipe_lookup_p1 {1 3 12 14}}
    {input 1455 mshr_pipe_lookup_p1 {6}}
    {input 1725 mshr_pipe_lookup_p1 {16-17}}
    {input 1745 mshr_pipe_lookup_p1 {18}}
    {input 1810 mshr_pipe_lookup_p1 {21}}
    {input 1815 mshr_pipe_lookup_p1 {19}}
    {input 1850 mshr_pipe_lookup_p1 {20}}
    {input 1900 mshr_pipe_lookup_p1 {22}}
    {input 1375 part_flags {6}}
    {input 1380 part_flags {9}}
    {input 1385 part_flags {1 14}}
    {input 1390 part_flags {10 13}}
    {input 1395 part_flags {15}}
    {input 1400 part_flags {8}}
    {input 1405 part_flags {3}}
    {input 1410 part_flags {2 5 7 11-12}}
    {input 1430 part_flags {0 4}}
    {input 1670 part_flags {41}}
    {input 1675 part_flags {25}}
    {input 1680 part_flags {47 63}}
    {input 1685 part_flags {28 33 39 44 57}}
    {input 1690 part_flags {31 43 61}}
    {input 1695 part_flags {19 34-35 38 45 51 54}}
    {input 1700 part_flags {18 27 29}}
    {input 1705 part_flags {17 23 49}}
    {input 1710 part_flags {22 36 50 55 59}}
    {input 1715 part_flags {42 60}}
    {input 1720 part_flags {26 52}}
    {input 1725 part_flags {20 40 46}}
    {input 1730 part_flags {24 30 53 62}}
    {input 1735 part_flags {32 37}}
    {input 1740 part_flags {58}}
    {input 1745 part_flags {16}}
    {input 1750 part_flags {21 56}}
    {input 1760 part_flags {48}}
    {output 180 pipe_data_cmd_p3 {64 66 68-73}}
    {output 190 pipe_data_cmd_p3 {49-51 53 56-61 63 65 67 74}}
    {output 215 pipe_data_cmd_p3 {52 54-55 62}}
    {output 235 pipe_data_cmd_p3 {87}}
    {output 255 pipe_data_cmd_p3 {33-40}}
    {output 275 pipe_data_cmd_p3 {14 41-48}}
    {output 285 pipe_data_cmd_p3 {76}}
    {output 330 pipe_data_cmd_p3 {78}}
    {output 340 pipe_data_cmd_p3 {75}}
    {output 375 pipe_data_cmd_p3 {77}}
    {output 405 pipe_data_cmd_p3 {22}}
    {output 430 pipe_data_cmd_p3 {25 31}}
    {output 450 pipe_data_cmd_p3 {21}}
    {output 455 pipe_data_cmd_p3 {32}}
    {output 460 pipe_data_cmd_p3 {23}}
    {output 735 pipe_data_cmd_p3 {15}}
    {output 755 pipe_data_cmd_p3 {24}}
    {output 780 pipe_data_cmd_p3 {13}}
    {output 835 pipe_data_cmd_p3 {16}}
    {output 860 pipe_data_cmd_p3 {18}}
    {output 865 pipe_data_cmd_p3 {0 19}}
    {output 880 pipe_data_cmd_p3 {17}}
    {output 885 pipe_data_cmd_p3 {20 81}}
    {output 890 pipe_data_cmd_p3 {82}}
    {output 895 pipe_data_cmd_p3 {79-80 83-85}}
    {output 920 pipe_data_cmd_p3 {86}}
    {output 945 pipe_data_cmd_p3 {1-12}}
    {output 950 pipe_data_cmd_p3 {26-30}}
    {output 650 pipe_err_event {53-55 57 60-67 70 72-73 76-78}}
    {output 655 pipe_err_event {68 71 74-75}}
    {output 665 pipe_err_event {56 58-59}}
    {output 670 pipe_err_event {69}}
    {output 695 pipe_err_event {1 38-44}}
    {output 715 pipe_err_event {0 37}}
    {output 725 pipe_err_event {45-52}}
    {output 750 pipe_err_event {22}}
    {output 780 pipe_err_event {23}}
    {output 790 pipe_err_event {17}}
    {output 830 pipe_err_event {12-16 19-20}}
    {output 850 pipe_err_event {18}}
    {output 860 pipe_err_event {10 21}}
    {output 865 pipe_err_event {25}}
    {output 870 pipe_err_event {24}}
    {output 885 pipe_err_event {11}}
    {output 965 pipe_err_event {29}}
    {output 970 pipe_err_event {26 28 30-31}}
    {output 985 pipe_err_event {27}}
    {output 1000 pipe_err_event {32}}
    {output 1005 pipe_err_event {33}}
    {output 1110 pipe_err_event {34 36}}
    {output 1130 pipe_err_event {35}}
    {output 1310 pipe_err_event {6 83}}
    {output 1315 pipe_err_event {9}}
    {output 1320 pipe_err_event {8}}
    {output 1325 pipe_err_event {3-4}}
    {output 1350 pipe_err_event {7}}
    {output 1380 pipe_err_event {5}}
    {output 1465 pipe_err_event {80}}
    {output 1475 pipe_err_event {79}}
    {output 1485 pipe_err_event {2}}
    {output 1490 pipe_err_event {82}}
    {output 1675 pipe_err_event {81}}
    {output 1375 pipe_ingress_hold {}}
    {output 600 pipe_ingress_outcome_p3 {7}}
    {output 605 pipe_ingress_outcome_p3 {6}}
    {output 610 pipe_ingress_outcome_p3 {5}}
    {output 615 pipe_ingress_outcome_p3 {10}}
    {output 630 pipe_ingress_outcome_p3 {2}}
    {output 645 pipe_ingress_outcome_p3 {4 9}}
    {output 665 pipe_ingress_outcome_p3 {3}}
    {output 675 pipe_ingress_outcome_p3 {1}}
    {output 700 pipe_ingress_outcome_p3 {0}}
    {output 760 pipe_ingress_outcome_p3 {8}}
    {output 990 pipe_ingress_outcome_p3 {16}}
    {output 1280 pipe_ingress_outcome_p3 {15}}
    {output 1295 pipe_ingress_outcome_p3 {13}}
    {output 1305 pipe_ingress_outcome_p3 {14}}
    {output 1310 pipe_ingress_outcome_p3 {11-12}}
    {output 310 pipe_maint_outcome_p3 {9 13 15}}
    {output 315 pipe_maint_outcome_p3 {8 10-12}}
    {output 320 pipe_maint_outcome_p3 {14}}
    {output 375 pipe_maint_outcome_p3 {7}}
    {output 460 pipe_maint_outcome_p3 {16}}
    {output 465 pipe_maint_outcome_p3 {17}}
    {output 640 pipe_maint_outcome_p3 {0}}
    {output 710 pipe_maint_outcome_p3 {18}}
    {output 780 pipe_maint_outcome_p3 {1}}
    {output 800 pipe_maint_outcome_p3 {2}}
    {output 845 pipe_maint_outcome_p3 {3-6}}
    {output 905 pipe_maint_outcome_p3 {19}}
    {output 1580 pipe_mshr_check_p3 {0}}
    {output 1600 pipe_mshr_check_p3 {6}}
    {output 1605 pipe_mshr_check_p3 {25 32 36}}
    {output 1610 pipe_mshr_check_p3 {24 31}}
    {output 1615 pipe_mshr_check_p3 {1-3 22 30 42}}
    {output 1620 pipe_mshr_check_p3 {4-5 9-10 12-14}}
    {output 1625 pipe_mshr_check_p3 {7-8 11 15 18-19 28 33 35 37 40}}
    {output 1630 pipe_mshr_check_p3 {17 21 26-27 39 41}}
    {output 1635 pipe_mshr_check_p3 {16 20 29 34 38}}
    {output 1640 pipe_mshr_check_p3 {23}}
    {output 1725 pipe_mshr_check_p3 {47}}
    {output 1755 pipe_mshr_check_p3 {46}}
    {output 1760 pipe_mshr_check_p3 {48}}
    {output 1790 pipe_mshr_check_p3 {44}}
    {output 1800 pipe_mshr_check_p3 {45}}
    {output 1840 pipe_mshr_check_p3 {43}}
    {output 545 pipe_mshr_cmd_p3 {80}}
    {output 615 pipe_mshr_cmd_p3 {75}}
    {output 625 pipe_mshr_cmd_p3 {73 79}}
    {output 630 pipe_mshr_cmd_p3 {76}}
    {output 635 pipe_mshr_cmd_p3 {77}}
    {output 640 pipe_mshr_cmd_p3 {78}}
    {output 645 pipe_mshr_cmd_p3 {74}}
    {output 735 pipe_mshr_cmd_p3 {22}}
    {output 740 pipe_mshr_cmd_p3 {19}}
    {output 745 pipe_mshr_cmd_p3 {18 20-21}}
    {output 945 pipe_mshr_cmd_p3 {5-16}}
    {output 950 pipe_mshr_cmd_p3 {0-4}}
    {output 960 pipe_mshr_cmd_p3 {25}}
    {output 965 pipe_mshr_cmd_p3 {26}}
    {output 970 pipe_mshr_cmd_p3 {23-24 27-29}}
    {output 995 pipe_mshr_cmd_p3 {30}}
    {output 1010 pipe_mshr_cmd_p3 {31-32}}
    {output 1015 pipe_mshr_cmd_p3 {33-36}}
    {output 1020 pipe_mshr_cmd_p3 {37-46 57}}
    {output 1025 pipe_mshr_cmd_p3 {47-56 58-72}}
    {output 1080 pipe_mshr_cmd_p3 {17}}
    {output 970 pipe_mshr_lookup_p1 {24}}
    {output 975 pipe_mshr_lookup_p1 {34}}
    {output 985 pipe_mshr_lookup_p1 {14 35 42}}
    {output 990 pipe_mshr_lookup_p1 {9 11 18 30}}
    {output 995 pipe_mshr_lookup_p1 {22 28}}
    {output 1000 pipe_mshr_lookup_p1 {17 32-33 37}}
    {output 1005 pipe_mshr_lookup_p1 {25 49}}
    {output 1010 pipe_mshr_lookup_p1 {41 46-47}}
    {output 1015 pipe_mshr_lookup_p1 {12}}
    {output 1020 pipe_mshr_lookup_p1 {10}}
    {output 1025 pipe_mshr_lookup_p1 {8}}
    {output 1030 pipe_mshr_lookup_p1 {19}}
    {output 1035 pipe_mshr_lookup_p1 {16 20}}
    {output 1050 pipe_mshr_lookup_p1 {38 43}}
    {output 1075 pipe_mshr_lookup_p1 {13}}
    {output 1095 pipe_mshr_lookup_p1 {27}}
    {output 1100 pipe_mshr_lookup_p1 {21 29}}
    {output 1110 pipe_mshr_lookup_p1 {45}}
    {output 1115 pipe_mshr_lookup_p1 {31 44}}
    {output 1120 pipe_mshr_lookup_p1 {26}}
    {output 1125 pipe_mshr_lookup_p1 {36 48}}
    {output 1130 pipe_mshr_lookup_p1 {40}}
    {output 1140 pipe_mshr_lookup_p1 {15}}
    {output 1170 pipe_mshr_lookup_p1 {39}}
    {output 1175 pipe_mshr_lookup_p1 {23}}
    {output 1200 pipe_mshr_lookup_p1 {50}}
    {output 1320 pipe_mshr_lookup_p1 {5}}
    {output 1325 pipe_mshr_lookup_p1 {4}}
    {output 1330 pipe_mshr_lookup_p1 {1}}
    {output 1335 pipe_mshr_lookup_p1 {3 6}}
    {output 1340 pipe_mshr_lookup_p1 {2 7}}
    {output 1345 pipe_mshr_lookup_p1 {0}}
    {output 840 pipe_part_update_p3 {12-13}}
    {output 860 pipe_part_update_p3 {15}}
    {output 870 pipe_part_update_p3 {14}}
    {output 890 pipe_part_update_p3 {16}}
    {output 975 pipe_part_update_p3 {21}}
    {output 1080 pipe_part_update_p3 {0}}
    {output 1085 pipe_part_update_p3 {7-8}}
    {output 1090 pipe_part_update_p3 {11}}
    {output 1100 pipe_part_update_p3 {9-10}}
    {output 1200 pipe_part_update_p3 {1}}
    {output 1235 pipe_part_update_p3 {6}}
    {output 1415 pipe_part_update_p3 {17}}
    {output 1420 pipe_part_update_p3 {20}}
    {output 1425 pipe_part_update_p3 {19}}
    {output 1440 pipe_part_update_p3 {18}}
    {output 1700 pipe_part_update_p3 {2}}
    {output 1710 pipe_part_update_p3 {3 5}}
    {output 1715 pipe_part_update_p3 {4}}
    {output 685 pipe_pred_lookup_p1 {9-10}}
    {output 710 pipe_pred_lookup_p1 {8}}
    {output 985 pipe_pred_lookup_p1 {7}}
    {output 1020 pipe_pred_lookup_p1 {0-3}}
    {output 1030 pipe_pred_lookup_p1 {4-6}}
    {output 1005 pipe_regs_commit_ack {}}
    {output 1355 pipe_rsp_opcode_p1 {2}}
    {output 1360 pipe_rsp_opcode_p1 {0-1}}
    {output 1225 pipe_rsp_partition_p1 {3}}
    {output 1245 pipe_rsp_partition_p1 {2}}
    {output 1275 pipe_rsp_partition_p1 {1}}
    {output 1310 pipe_rsp_partition_p1 {0}}
    {output 615 pipe_rsp_slot_release_p3 {}}
    {output 785 pipe_rsp_slot_reserve_p0 {}}
    {output 270 pipe_sampler_access_p3 {53}}
    {output 865 pipe_sampler_access_p3 {8}}
    {output 895 pipe_sampler_access_p3 {47}}
    {output 900 pipe_sampler_access_p3 {48}}
    {output 905 pipe_sampler_access_p3 {49-50}}
    {output 915 pipe_sampler_access_p3 {35-37 40-41 43-44}}
    {output 920 pipe_sampler_access_p3 {38-39 42}}
    {output 950 pipe_sampler_access_p3 {7}}
    {output 955 pipe_sampler_access_p3 {0-3}}
    {output 965 pipe_sampler_access_p3 {4-6 9-10}}
    {output 985 pipe_sampler_access_p3 {11-34}}
    {output 1050 pipe_sampler_access_p3 {46}}
    {output 1075 pipe_sampler_access_p3 {45 51}}
    {output 1100 pipe_sampler_access_p3 {52}}
    {output 1250 pipe_stall {}}
    {output -75 pipe_victim_req_p2 {196}}
    {output 145 pipe_victim_req_p2 {197}}
    {output 580 pipe_victim_req_p2 {195}}
    {output 590 pipe_victim_req_p2 {194}}
    {output 640 pipe_victim_req_p2 {193}}
    {output 660 pipe_victim_req_p2 {192}}
    {output 975 pipe_victim_req_p2 {10}}
    {output 980 pipe_victim_req_p2 {11}}
    {output 990 pipe_victim_req_p2 {5 13-15}}
    {output 1000 pipe_victim_req_p2 {1-4 6 9 177 180}}
    {output 1005 pipe_victim_req_p2 {0 7-8 12 181 189}}
    {output 1010 pipe_victim_req_p2 {178-179 182 185-186 202}}
    {output 1015 pipe_victim_req_p2 {176 183-184 188 190}}
    {output 1020 pipe_victim_req_p2 {187}}
    {output 1025 pipe_victim_req_p2 {191}}
    {output 1055 pipe_victim_req_p2 {50}}
    {output 1060 pipe_victim_req_p2 {62 86 92 130}}
    {output 1065 pipe_victim_req_p2 {118 122 138 142 154 170}}
    {output 1070 pipe_victim_req_p2 {38 74 110 114 126 134 146 150 158 166 174}}
    {output 1080 pipe_victim_req_p2 {20 32 91 103-104}}
    {output 1085 pipe_victim_req_p2 {26 44 56}}
    {output 1090 pipe_victim_req_p2 {16 22 28 34 46 68 80 85 98 129 199}}
    {output 1095 pipe_victim_req_p2 {35 40-41 43 52 58 61 64 79 89 100-101 106}}
    {output 1100 pipe_victim_req_p2 {19 23 37 47 49 53 55 59 70 76 88 94 107 117 131 162}}
    {output 1105 pipe_victim_req_p2 {17 25 29 31 39 65 71 73 97 119}}
    {output 1110 pipe_victim_req_p2 {21 45 51 63 67 77 82-83 90 109 141 163}}
    {output 1115 pipe_victim_req_p2 {33 36 42 54 57 69 102 105 108 111 113 115 121 123 137 139 145 151 161 169 171}}
    {output 1120 pipe_victim_req_p2 {18 24 27 30 48 60 66 75 81 93 95 99 112 120 125 127-128 133 135 143 147 149 153 160 165 167}}
    {output 1125 pipe_victim_req_p2 {72 116 124 140 155 157 159 175}}
    {output 1130 pipe_victim_req_p2 {78 84 87 136 144 148 168 173 200-201}}
    {output 1135 pipe_victim_req_p2 {132 164}}
    {output 1140 pipe_victim_req_p2 {96}}
    {output 1145 pipe_victim_req_p2 {156 198}}
    {output 1150 pipe_victim_req_p2 {152 172}}
    {output 435 pipe_wbb_alloc_p3 {40}}
    {output 445 pipe_wbb_alloc_p3 {23}}
    {output 450 pipe_wbb_alloc_p3 {16-22 24-39 41}}
    {output 455 pipe_wbb_alloc_p3 {12-13}}
    {output 460 pipe_wbb_alloc_p3 {14-15}}
    {output 470 pipe_wbb_alloc_p3 {2-5}}
    {output 475 pipe_wbb_alloc_p3 {8-11}}
    {output 485 pipe_wbb_alloc_p3 {0-1 6-7}}
    {output 610 pipe_wbb_alloc_p3 {54}}
    {output 810 pipe_wbb_alloc_p3 {53}}
    {output 975 pipe_wbb_alloc_p3 {42}}
    {output 980 pipe_wbb_alloc_p3 {48}}
    {output 1000 pipe_wbb_alloc_p3 {50}}
    {output 1010 pipe_wbb_alloc_p3 {43 51}}
    {output 1025 pipe_wbb_alloc_p3 {52}}
    {output 1035 pipe_wbb_alloc_p3 {49}}
    {output 1040 pipe_wbb_alloc_p3 {44}}
    {output 1045 pipe_wbb_alloc_p3 {47}}
    {output 1050 pipe_wbb_alloc_p3 {45-46}}
    {output 900 pipe_wbb_lookup_p1 {2}}
    {output 910 pipe_wbb_lookup_p1 {0-1 3-7}}
    {output 970 pipe_wbb_lookup_p1 {50}}
    {output 1450 pipe_wbb_lookup_p1 {34}}
    {output 1455 pipe_wbb_lookup_p1 {39}}
    {output 1460 pipe_wbb_lookup_p1 {31 33 38}}
    {output 1465 pipe_wbb_lookup_p1 {48}}
    {output 1470 pipe_wbb_lookup_p1 {8 17 20 22-25 30 37 40 42 46}}
    {output 1475 pipe_wbb_lookup_p1 {26 28-29 35 45}}
    {output 1480 pipe_wbb_lookup_p1 {10 12 32 47}}
    {output 1485 pipe_wbb_lookup_p1 {16 21 27 43-44}}
    {output 1490 pipe_wbb_lookup_p1 {9}}
    {output 1495 pipe_wbb_lookup_p1 {13-14 18-19 41}}
    {output 1500 pipe_wbb_lookup_p1 {36 49}}
    {output 1505 pipe_wbb_lookup_p1 {11 15}}
    {input 1125 pred_pipe_row_p2 {13}}
    {input 1135 pred_pipe_row_p2 {10}}
    {input 1155 pred_pipe_row_p2 {11}}
    {input 1200 pred_pipe_row_p2 {12}}
    {input 1355 pred_pipe_row_p2 {3-6}}
    {input 1395 pred_pipe_row_p2 {8-9}}
    {input 1405 pred_pipe_row_p2 {1-2 7}}
    {input 1420 pred_pipe_row_p2 {0}}
    {input 720 pred_srrip_force {}}
    {input 410 regs_pipe_commit_req {}}
    {input 875 rsp_pipe_partition_p1 {0}}
    {input 910 rsp_pipe_partition_p1 {1}}
    {input 940 rsp_pipe_partition_p1 {2}}
    {input 960 rsp_pipe_partition_p1 {3}}
    {input 615 rsp_pipe_slot_available {}}
    {input 210 victim_pipe_result_p3 {4}}
    {input 215 victim_pipe_result_p3 {5}}
    {input 220 victim_pipe_result_p3 {2}}
    {input 225 victim_pipe_result_p3 {8}}
    {input 230 victim_pipe_result_p3 {7}}
    {input 260 victim_pipe_result_p3 {6}}
    {input 1050 victim_pipe_result_p3 {1}}
    {input 1065 victim_pipe_result_p3 {0}}
    {input 1200 victim_pipe_result_p3 {3}}
    {input 520 wake {3-4 6 19-20 22 35-36 38 51-52 54}}
    {input 525 wake {5 12 21 28 37 44 53 60}}
    {input 530 wake {14 16 24 30-32 46 48 55-56 62-64}}
    {input 535 wake {7-8 10 13 15 17-18 23 25-26 29 33-34 39-42 45 47 50 57-58 61 65-66}}
    {input 540 wake {9 11 27 43 49 59}}
    {input 580 wake {118}}
    {input 585 wake {116}}
    {input 590 wake {84 115}}
    {input 595 wake {67 76 78-79 85-86 99-100 117 119 121}}
    {input 600 wake {77 80 83 101 120}}
    {input 605 wake {70 87-88 108}}
    {input 610 wake {68 89 102-104}}
    {input 615 wake {69 71 73 75 81 94 96 105 110-112 114 127}}
    {input 620 wake {74 92-93 95 109 113 122}}
    {input 625 wake {72 90 97 106-107}}
    {input 630 wake {91 124}}
    {input 635 wake {98 128 130}}
    {input 640 wake {82 125-126 129}}
    {input 665 wake {123}}
    {input 765 wake {1}}
    {input 930 wake {2}}
    {input 1520 wake {0}}
    {input 5 wbb_pipe_free {17}}
    {input 15 wbb_pipe_free {15-16 23}}
    {input 25 wbb_pipe_free {22}}
    {input 30 wbb_pipe_free {19 21}}
    {input 35 wbb_pipe_free {12}}
    {input 40 wbb_pipe_free {11 13}}
    {input 50 wbb_pipe_free {20}}
    {input 60 wbb_pipe_free {14}}
    {input 80 wbb_pipe_free {18}}
    {input 790 wbb_pipe_free {3-4}}
    {input 795 wbb_pipe_free {5}}
    {input 800 wbb_pipe_free {2}}
    {input 805 wbb_pipe_free {7}}
    {input 810 wbb_pipe_free {10}}
    {input 830 wbb_pipe_free {1 9}}
    {input 840 wbb_pipe_free {8}}
    {input 860 wbb_pipe_free {6}}
    {input 865 wbb_pipe_free {0}}
    {input 1230 wbb_pipe_lookup_p1 {0}}
    {input 1245 wbb_pipe_lookup_p1 {1}}
    {input 1265 wbb_pipe_lookup_p1 {2}}
    {input 1305 wbb_pipe_lookup_p1 {3}}
    {input 1335 wbb_pipe_lookup_p1 {5}}
    {input 1370 wbb_pipe_lookup_p1 {4}}
    {input 1385 wbb_pipe_lookup_p1 {6}}
  }
  sfl_victim_sel {
    {input 250 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4 41 504 508-509}}
    {input 650 cfg {505}}
    {input 655 cfg {74 136 157 248 360}}
    {input 660 cfg {44 159}}
    {input 665 cfg {75 78 249 312 428}}
    {input 670 cfg {152-153 250-251 280 364 507 510}}
    {input 675 cfg {40 42 48-49 51 154-156 171 232 264 424 506}}
    {input 680 cfg {5 50 59 425}}
    {input 685 cfg {45-46 57 72 76 137 158 314 361 427}}
    {input 690 cfg {47 56 58 73 79 138 200-201 282 344 366-367 426 542}}
    {input 695 cfg {77 160-161 189 281 284 313 345 362 365}}
    {input 700 cfg {91 168-170 172 233 266 283 346 472 488-489 492}}
    {input 705 cfg {60-61 64 95 258 265 297 300 456 541 544}}
    {input 710 cfg {6 62 88 120 176 185 235 252 289 296 320 331 363}}
    {input 715 cfg {65 82 89-90 121 162 184 350 382 475 523 543 545}}
    {input 720 cfg {66 80 124 140-142 163 174 186 188 202 216-217 319 347 349 381 383 474 491}}
    {input 725 cfg {123 190 218 225-226 234 298 378-380 437 490}}
    {input 730 cfg {7 43 63 81 83 92 107 122 127 177 220-221 224 240 256 329-330 332 412 434 457 473}}
    {input 735 cfg {94 129 143 173 178-179 238-239 257 259 299 302 315 321 328 351 353 376-377 411 435 440 458 528 536-537}}
    {input 740 cfg {128 139 145-147 187 191 204 227 236-237 241 253-254 267 288 303-305 316 348 354 476 478 513 522 524 529-530 538 540}}
    {input 745 cfg {104-105 125 144 148 219 223 269-270 285 287 318 322 352 433 511 520 526-527}}
    {input 750 cfg {93 96 106 108 126 130 206-208 242 271 286 414 430 436 495 512 521}}
    {input 755 cfg {97 109-112 192-193 205 209 255 273 290-291 370 408-409 413 415 431 460 464 497 525 531}}
    {input 760 cfg {131 175 210-211 268 272 317 323 368 429 441 444 477 479}}
    {input 765 cfg {113 195 301 392 410 462-463 466 480}}
    {input 770 cfg {194 196 222 260-261 371 384-385 393 442 445 459 465}}
    {input 775 cfg {132 197 203 274 447 461 493-494 496 498-499 539}}
    {input 780 cfg {68 98-99 228 243 334-335 337 355 394 432 443 467}}
    {input 785 cfg {10 14 18 22 26 30 38 244 293-294 336 514 533}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 67 180 395 416 446 448 547}}
    {input 795 cfg {53 338 369 372 396 417 482 532}}
    {input 800 cfg {114 164-165 292 373 397-398 451-452 481 546 548}}
    {input 805 cfg {263 276-277 399 401}}
    {input 810 cfg {11 15 19 23 27 31 35 39 52 133-134 151 400 402 483}}
    {input 815 cfg {9 13 17 21 25 29 33 37 84-85 115-116 198 275 333 339 449 534}}
    {input 820 cfg {69-70 100-101 181 245 340 535}}
    {input 825 cfg {118-119 149 212 295 358 386 549}}
    {input 830 cfg {54-55 86 182 246-247 403 418 516 550}}
    {input 835 cfg {135 150 229 262 324-325 341 484 515}}
    {input 840 cfg {71 166 213 306 343 357 450 470}}
    {input 845 cfg {117 214 231 356 374 471 485 500-501 517}}
    {input 850 cfg {103 167 199 309 438 453 468-469 518 771 775 803 807}}
    {input 855 cfg {230 359 486-487 755 759 770 787 791 802}}
    {input 860 cfg {307 388 643 647 754 786}}
    {input 865 cfg {87 102 183 308 326 387 611 615 627 631 642}}
    {input 870 cfg {310 375 454 519 563 567 579 583 595 599 626 659 663 691 695 707 711 723 727 739 743}}
    {input 875 cfg {278 389 404 455 502 551 578 610 658 675 679 706 738}}
    {input 880 cfg {279 421 439 503 562 568 570-571 573-577 580-582 594 600 602-603 605-609 612-614 674 690 696 698-699 701-705 708-710 722 728 730-731 733-737 740-742 760 762-763 765-769 772-774 792 794-795 797-801 804-806}}
    {input 885 cfg {215 552 554-555 557-561 564-566 584 586-587 589-593 596-598 632 634-635 637-641 644-646 680 682-683 685-689 692-694 712 714-715 717-721 724-726 744 746-747 749-753 756-758 761 764 776 778-779 781-785 788-790 793 796}}
    {input 890 cfg {342 405 420 616 618-619 621-625 628-630 633 636 745 748 777 780}}
    {input 895 cfg {391 419 617 620 648 650-651 653-657 660-662}}
    {input 900 cfg {327 569 572 601 604 649 652 664 666-667 669-673 676-678 697 700 729 732}}
    {input 905 cfg {406 553 556 585 588 665 668 681 684 713 716}}
    {input 910 cfg {423}}
    {input 915 cfg {311 390}}
    {input 920 cfg {422}}
    {input 925 cfg {407}}
    {input 940 cfg {0}}
    {input 1375 part_flags {6}}
    {input 1380 part_flags {9}}
    {input 1385 part_flags {1 14}}
    {input 1390 part_flags {10 13}}
    {input 1395 part_flags {15}}
    {input 1400 part_flags {8}}
    {input 1405 part_flags {3}}
    {input 1410 part_flags {2 5 7 11-12}}
    {input 1430 part_flags {0 4}}
    {input 1670 part_flags {41}}
    {input 1675 part_flags {25}}
    {input 1680 part_flags {47 63}}
    {input 1685 part_flags {28 33 39 44 57}}
    {input 1690 part_flags {31 43 61}}
    {input 1695 part_flags {19 34-35 38 45 51 54}}
    {input 1700 part_flags {18 27 29}}
    {input 1705 part_flags {17 23 49}}
    {input 1710 part_flags {22 36 50 55 59}}
    {input 1715 part_flags {42 60}}
    {input 1720 part_flags {26 52}}
    {input 1725 part_flags {20 40 46}}
    {input 1730 part_flags {24 30 53 62}}
    {input 1735 part_flags {32 37}}
    {input 1740 part_flags {58}}
    {input 1745 part_flags {16}}
    {input 1750 part_flags {21 56}}
    {input 1760 part_flags {48}}
    {input 735 pipe_stall {}}
    {input 830 pipe_victim_req_p2 {172}}
    {input 835 pipe_victim_req_p2 {152 156 198}}
    {input 840 pipe_victim_req_p2 {96}}
    {input 850 pipe_victim_req_p2 {78 84 87 132 136 144 148 164 168 173 201}}
    {input 855 pipe_victim_req_p2 {72 124 140 157 159 175 200}}
    {input 860 pipe_victim_req_p2 {18 24 27 30 60 66 75 81 93 99 112 116 120 125 127-128 133 135 143 147 149 153 155 160 165 167}}
    {input 865 pipe_victim_req_p2 {33 48 54 57 69 95 108 111 113 115 121 123 137 139 145 151 169 171}}
    {input 870 pipe_victim_req_p2 {21 36 42 45 51 63 67 77 82-83 90 102 105 141 161 163}}
    {input 875 pipe_victim_req_p2 {25 29 31 39 65 73 97 109 119}}
    {input 880 pipe_victim_req_p2 {17 19 37 47 49 59 70-71 76 88 94 117 131 162}}
    {input 885 pipe_victim_req_p2 {23 35 41 43 52-53 55 61 64 79 89 106-107}}
    {input 890 pipe_victim_req_p2 {16 22 28 34 40 46 58 68 85 98 100-101 129 199}}
    {input 895 pipe_victim_req_p2 {26 56 80}}
    {input 900 pipe_victim_req_p2 {44 91 103}}
    {input 905 pipe_victim_req_p2 {20 32 104}}
    {input 910 pipe_victim_req_p2 {38 74 110 158 174}}
    {input 915 pipe_victim_req_p2 {114 118 122 126 134 138 142 146 150 154 166 170}}
    {input 920 pipe_victim_req_p2 {62 86 92 130}}
    {input 925 pipe_victim_req_p2 {50}}
    {input 955 pipe_victim_req_p2 {191}}
    {input 960 pipe_victim_req_p2 {187}}
    {input 965 pipe_victim_req_p2 {176 183-184 188 190}}
    {input 970 pipe_victim_req_p2 {178-179 182 185-186 202}}
    {input 975 pipe_victim_req_p2 {0 7-8 12 181 189}}
    {input 980 pipe_victim_req_p2 {2-3 6 9 177 180}}
    {input 985 pipe_victim_req_p2 {1 4}}
    {input 990 pipe_victim_req_p2 {5 13-14}}
    {input 995 pipe_victim_req_p2 {15}}
    {input 1000 pipe_victim_req_p2 {11}}
    {input 1010 pipe_victim_req_p2 {10}}
    {input 1325 pipe_victim_req_p2 {192}}
    {input 1345 pipe_victim_req_p2 {193}}
    {input 1390 pipe_victim_req_p2 {194}}
    {input 1400 pipe_victim_req_p2 {195}}
    {input 1835 pipe_victim_req_p2 {197}}
    {input 2055 pipe_victim_req_p2 {196}}
    {output 780 victim_pipe_result_p3 {3}}
    {output 915 victim_pipe_result_p3 {0}}
    {output 930 victim_pipe_result_p3 {1}}
    {output 1725 victim_pipe_result_p3 {6}}
    {output 1755 victim_pipe_result_p3 {7-8}}
    {output 1760 victim_pipe_result_p3 {2}}
    {output 1765 victim_pipe_result_p3 {5}}
    {output 1770 victim_pipe_result_p3 {4}}
  }
  sfl_wbb {
    {input 1075 axi_wbb_write_req_ready {}}
    {input 720 axi_wbb_write_rsp {2}}
    {input 755 axi_wbb_write_rsp {1 3-5}}
    {input 760 axi_wbb_write_rsp {6}}
    {input 955 axi_wbb_write_rsp {0}}
    {input 765 axi_wbb_write_rsp_valid {}}
    {input 695 data_wbb_data_p5 {584}}
    {input 720 data_wbb_data_p5 {585}}
    {input 750 data_wbb_data_p5 {586}}
    {input 780 data_wbb_data_p5 {587}}
    {input 795 data_wbb_data_p5 {589}}
    {input 830 data_wbb_data_p5 {588}}
    {input 1140 data_wbb_data_p5 {28 66 68-70}}
    {input 1145 data_wbb_data_p5 {8-27 29-65 67 71}}
    {input 1485 data_wbb_data_p5 {577 579}}
    {input 1490 data_wbb_data_p5 {375 383 542}}
    {input 1495 data_wbb_data_p5 {330 334 337 466 578}}
    {input 1500 data_wbb_data_p5 {2 6-7 332-333 335 352 367 384 457 460 465 467 513 517}}
    {input 1505 data_wbb_data_p5 {315 329 336 344 359 464 472 514 516 518 524 539 550}}
    {input 1510 data_wbb_data_p5 {265 305 314 324-325 338 353 368 456 458 461-463 470 478 515 527 534 580-583}}
    {input 1515 data_wbb_data_p5 {266 268-269 271-273 307 313 321-322 326 331 370 390 469 471 473 475 479 482 485-486 495 498 503 505 507 511 531 537 541 556 560 566 568}}
    {input 1520 data_wbb_data_p5 {4 270 274 282-283 288 459 519 529 532 536 538 540 549 552-553 557 561 565 569 573}}
    {input 1525 data_wbb_data_p5 {0 3 264 289 323 328 364 369 371-374 377-378 381-382 488 554 575}}
    {input 1530 data_wbb_data_p5 {72 76 78-79 132 138 202 248 318-319 362 366 379-380 453 468 474 476-477 480-481 483-484 489-490 492 521 523 528 546 562}}
    {input 1535 data_wbb_data_p5 {73-74 133-134 137 141-142 145-146 187 200 204-210 213 259 276 286 291 293 299 301 306 308-311 316-317 320 391 393 452 500-502 504 506 508 510 512 525 545 548 574}}
    {input 1540 data_wbb_data_p5 {1 77 80-82 131 135-136 167 182 188 203 217 221 228 232 249 263 312 327 394 397-398 404 435 450 454 497 509 526 530 533 535 543 558 564 570 572}}
    {input 1545 data_wbb_data_p5 {83 86 88 95 98-99 101 112 122 124-127 140 143-144 149-152 158 161 164-166 173 176 180-181 183 189 192 195-198 201 231 277 292 304 341-343 346-351 356-358 363 365 387-389 396 419 449 451 487 491 493-494 496 522 576}}
    {input 1550 data_wbb_data_p5 {75 89 104 120 154-157 185-186 220 267 275 278-280 284-285 287 290 294-298 300 302-303 355 361 376 385-386 392 399-402 499 520 544 547 551 555 559 563 567 571}}
    {input 1555 data_wbb_data_p5 {5 129-130 163 194 216 225 281 339-340 345 354 360 427}}
    {input 1560 data_wbb_data_p5 {148 214 233-234 240 260 417 425 443}}
    {input 1565 data_wbb_data_p5 {211-212 218-219 226 237 241-247 250-252 256 262 403 408-413 423 426 428 442 444}}
    {input 1570 data_wbb_data_p5 {215 229-230 257-258}}
    {input 1575 data_wbb_data_p5 {84-85 87 90-94 96-97 100 102-103 105-111 113-114 116-119 128 175 191 239 395 406-407 415 421-422 429-432 438 441 445 448 455}}
    {input 1580 data_wbb_data_p5 {115 121 123 139 160 193 222-224 227 235-236 238 254-255 261 405 414 416 418 420 424 434 436 446-447}}
    {input 1585 data_wbb_data_p5 {174 184 190 199 253}}
    {input 1590 data_wbb_data_p5 {153 159 168 433}}
    {input 1595 data_wbb_data_p5 {147 177-179 437 439-440}}
    {input 1600 data_wbb_data_p5 {162 169-172}}
    {input 930 pipe_wbb_alloc_p3 {45-46}}
    {input 935 pipe_wbb_alloc_p3 {47}}
    {input 940 pipe_wbb_alloc_p3 {44}}
    {input 945 pipe_wbb_alloc_p3 {49}}
    {input 955 pipe_wbb_alloc_p3 {52}}
    {input 970 pipe_wbb_alloc_p3 {43}}
    {input 975 pipe_wbb_alloc_p3 {51}}
    {input 980 pipe_wbb_alloc_p3 {50}}
    {input 1000 pipe_wbb_alloc_p3 {48}}
    {input 1010 pipe_wbb_alloc_p3 {42}}
    {input 1170 pipe_wbb_alloc_p3 {53}}
    {input 1370 pipe_wbb_alloc_p3 {54}}
    {input 1495 pipe_wbb_alloc_p3 {6-7}}
    {input 1500 pipe_wbb_alloc_p3 {0-1}}
    {input 1505 pipe_wbb_alloc_p3 {8-11}}
    {input 1510 pipe_wbb_alloc_p3 {2-5}}
    {input 1520 pipe_wbb_alloc_p3 {14-15}}
    {input 1525 pipe_wbb_alloc_p3 {12-13}}
    {input 1530 pipe_wbb_alloc_p3 {16-22 24-39 41}}
    {input 1535 pipe_wbb_alloc_p3 {23}}
    {input 1545 pipe_wbb_alloc_p3 {40}}
    {input 475 pipe_wbb_lookup_p1 {15}}
    {input 480 pipe_wbb_lookup_p1 {11 36 49}}
    {input 485 pipe_wbb_lookup_p1 {13-14 18}}
    {input 490 pipe_wbb_lookup_p1 {9 19 41}}
    {input 495 pipe_wbb_lookup_p1 {16 27 43}}
    {input 500 pipe_wbb_lookup_p1 {10 12 21 44 47}}
    {input 505 pipe_wbb_lookup_p1 {26 28-29 32 45}}
    {input 510 pipe_wbb_lookup_p1 {8 17 20 22-25 30 35 37 40 42 46}}
    {input 520 pipe_wbb_lookup_p1 {31 33 38 48}}
    {input 525 pipe_wbb_lookup_p1 {39}}
    {input 530 pipe_wbb_lookup_p1 {34}}
    {input 1010 pipe_wbb_lookup_p1 {50}}
    {input 1070 pipe_wbb_lookup_p1 {0-1 3-7}}
    {input 1080 pipe_wbb_lookup_p1 {2}}
    {output 1215 wbb_any_free {}}
    {output 1020 wbb_axi_write_req {626-631}}
    {output 1180 wbb_axi_write_req {0-583}}
    {output 1215 wbb_axi_write_req {595}}
    {output 1220 wbb_axi_write_req {585 587-588 590 592-593 596-625}}
    {output 1225 wbb_axi_write_req {584 586 589 591 594}}
    {output 1315 wbb_axi_write_req_valid {}}
    {output 1115 wbb_pipe_free {0}}
    {output 1120 wbb_pipe_free {6}}
    {output 1140 wbb_pipe_free {8}}
    {output 1150 wbb_pipe_free {1 9}}
    {output 1170 wbb_pipe_free {10}}
    {output 1180 wbb_pipe_free {2 7}}
    {output 1190 wbb_pipe_free {3-5}}
    {output 1900 wbb_pipe_free {18}}
    {output 1925 wbb_pipe_free {14}}
    {output 1930 wbb_pipe_free {20}}
    {output 1940 wbb_pipe_free {11}}
    {output 1945 wbb_pipe_free {13}}
    {output 1950 wbb_pipe_free {12 19}}
    {output 1955 wbb_pipe_free {21-22}}
    {output 1965 wbb_pipe_free {15}}
    {output 1970 wbb_pipe_free {16 23}}
    {output 1975 wbb_pipe_free {17}}
    {output 595 wbb_pipe_lookup_p1 {6}}
    {output 615 wbb_pipe_lookup_p1 {4}}
    {output 645 wbb_pipe_lookup_p1 {5}}
    {output 680 wbb_pipe_lookup_p1 {3}}
    {output 715 wbb_pipe_lookup_p1 {2}}
    {output 735 wbb_pipe_lookup_p1 {1}}
    {output 750 wbb_pipe_lookup_p1 {0}}
    {output 950 wbb_tracker_busy {16 20 35 59}}
    {output 955 wbb_tracker_busy {28-29 40 44-45}}
    {output 960 wbb_tracker_busy {7 10}}
    {output 965 wbb_tracker_busy {0-6 8-9 11-15 17-19 21-25 27 30-34 36-39 41-43 46-58 60-63}}
    {output 970 wbb_tracker_busy {26}}
    {output 1040 wbb_tracker_error {16 23 57}}
    {output 1045 wbb_tracker_error {8-9 11 14 21-22 26 29 31 34-35 40-43 46-47 59-60 63}}
    {output 1050 wbb_tracker_error {4 15 25 36-37 51 54}}
    {output 1060 wbb_tracker_error {5 58}}
    {output 1065 wbb_tracker_error {1-2 7 12-13 18-20 24 27-28 30 32-33 38 44-45 52 61-62}}
    {output 1070 wbb_tracker_error {0 3 6 10 17 39 48-50 53 55-56}}
    {output 1440 wbb_tracker_freed {8 24 40 56}}
    {output 1445 wbb_tracker_freed {6-7 10 14-15 22-23 26 30-31 38-39 42 46-47 54-55 58 62-63}}
    {output 1450 wbb_tracker_freed {4-5 11-13 20-21 27-29 36-37 43-45 52-53 59-61}}
    {output 1455 wbb_tracker_freed {9 25 41 57}}
    {output 1460 wbb_tracker_freed {0 2-3 18-19 34-35 50-51}}
    {output 1465 wbb_tracker_freed {1 16-17 32-33 48-49}}
  }
}
# END GENERATED BUDGETS

# A unit laid out as its own top has its own clock tree, while its
# neighbours' flops sit on the same balanced tree as its own. Its port delays
# are therefore taken from the clock at one of its flops, so that the
# insertion delay of its tree is not counted as a hold margin on the inputs
# or as lost time on the outputs.
set design [current_design]
set reference_args {}
if { [dict exists $unit_port_budgets $design] } {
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

if { [dict exists $unit_port_budgets $design] } {
  foreach budget [dict get $unit_port_budgets $design] {
    lassign $budget direction delay bus bits
    set ports {}
    if { $bits == "" } {
      set ports [get_ports $bus]
    } else {
      foreach run $bits {
        lassign [split $run -] first last
        if { $last == "" } {
          set last $first
        }
        for { set bit $first } { $bit <= $last } { incr bit } {
          lappend ports [get_ports "$bus\[$bit\]"]
        }
      }
    }
    if { $direction == "input" } {
      set_input_delay -clock $clk_name -max $delay {*}$reference_args $ports
      set_input_delay -clock $clk_name -min $unit_input_min {*}$reference_args $ports
    } else {
      set_output_delay -clock $clk_name -max $delay {*}$reference_args $ports
      set_output_delay -clock $clk_name -min $unit_output_min {*}$reference_args $ports
    }
  }
}

# rst_n carries the same budgets as the other inputs and is timed after
# placement, when the reset tree is buffered. Before that the synthesis
# report and the early layout stages turn recovery and removal checks off,
# so the reset reaches only data pins there.

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

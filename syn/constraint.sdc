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
    {output 1615 axi_mshr_read_rsp {523}}
    {output 1630 axi_mshr_read_rsp {525}}
    {output 1640 axi_mshr_read_rsp {526}}
    {output 1665 axi_mshr_read_rsp {521}}
    {output 1680 axi_mshr_read_rsp {524}}
    {output 1710 axi_mshr_read_rsp {522}}
    {output 1700 axi_mshr_read_rsp_valid {}}
    {output 900 axi_read_err_event {44-83}}
    {output 920 axi_read_err_event {86}}
    {output 930 axi_read_err_event {43 84}}
    {output 940 axi_read_err_event {8-9}}
    {output 945 axi_read_err_event {16-21}}
    {output 1020 axi_read_err_event {0-4 6-7 10-15 22-42 85 87-89}}
    {output 1025 axi_read_err_event {5}}
    {output 905 axi_wbb_write_req_ready {}}
    {output 1025 axi_wbb_write_rsp {0}}
    {output 1220 axi_wbb_write_rsp {6}}
    {output 1225 axi_wbb_write_rsp {4-5}}
    {output 1230 axi_wbb_write_rsp {1 3}}
    {output 1260 axi_wbb_write_rsp {2}}
    {output 1215 axi_wbb_write_rsp_valid {}}
    {output 910 axi_write_err_event {45-83}}
    {output 930 axi_write_err_event {85}}
    {output 935 axi_write_err_event {8-9}}
    {output 940 axi_write_err_event {43-44 84}}
    {output 945 axi_write_err_event {16-21}}
    {output 1020 axi_write_err_event {0-7 10-15 22-42 86-89}}
    {input 1165 mshr_axi_read_req {42-45 47}}
    {input 1170 mshr_axi_read_req {0-11 13-25 29-38 40}}
    {input 1175 mshr_axi_read_req {41 46}}
    {input 1180 mshr_axi_read_req {12 26-28 39}}
    {input 850 mshr_axi_read_req_valid {}}
    {input 1735 mshr_axi_read_rsp_ready {}}
    {input 760 wbb_axi_write_req {584-594 596-625}}
    {input 765 wbb_axi_write_req {595}}
    {input 800 wbb_axi_write_req {0-583}}
    {input 960 wbb_axi_write_req {626-631}}
    {input 665 wbb_axi_write_req_valid {}}
  }
  sfl_data_array {
    {output 940 data_err_event {86}}
    {output 955 data_err_event {43-84}}
    {output 960 data_err_event {0 2 10 28-39 85 87}}
    {output 965 data_err_event {1 3-4 8-9 11-15}}
    {output 1020 data_err_event {5-7 16-27 40-42 88}}
    {output 1030 data_err_event {89}}
    {output 1155 data_ingress_wdb_free_p5 {3}}
    {output 1165 data_ingress_wdb_free_p5 {1-2 4-5}}
    {output 1175 data_ingress_wdb_free_p5 {0}}
    {output 895 data_ingress_wdb_read_p4 {5}}
    {output 1010 data_ingress_wdb_read_p4 {0-4}}
    {output 760 data_mshr_fill_ready {}}
    {output 1775 data_pipe_stall_req {}}
    {output 370 data_rsp_push_p5 {32 47}}
    {output 380 data_rsp_push_p5 {42 62}}
    {output 385 data_rsp_push_p5 {20 22-24 26-27 30-31 33 37 39 41 45-46 48 57 61 63 105-107 212 216 221 236 244 247 252}}
    {output 390 data_rsp_push_p5 {3 19 21 34-36 38 58 64 75 86 89-91 93-96 100 102-104 120 132-133 135 468 483 499}}
    {output 395 data_rsp_push_p5 {85 111 256 459 462 466 473 477-478 481 504 508-509 512}}
    {output 400 data_rsp_push_p5 {29 43 59 84 87-88 92 98-99 101 108-110 129 131 134 215 241-242 246 356-357 387-388 463 488 492-493 496}}
    {output 405 data_rsp_push_p5 {11 25 40 60 211 226 229-231 456 469-470 474 484 489 500 505}}
    {output 410 data_rsp_push_p5 {130 147-148 153 157 160 163 165 168-169 172-173 177 179 185 189 193-194 196 203 217 232 234 250 263 327 485 497 501}}
    {output 415 data_rsp_push_p5 {28 44 56 71 82-83 113 116 119 121 123 125-127 149 151-152 161 164 166 174 180 182-183 190-192 195 197-199 213 218-219 227-228 243 248-249 296 323-324 465}}
    {output 420 data_rsp_push_p5 {1 49 117 124 150 158-159 167 175-176 178 181 184 188 235 251 278-280 282-284 286-287 294-295 298 300-303 325-326 345 348 352 360 457-458 460-461 476 486-487 490 495 502-503 506-507 511}}
    {output 425 data_rsp_push_p5 {2 12 14-16 50 52-54 66 69-70 72-74 76-77 79-80 156 186-187 220 233 277 285 288 292-293 297 299 321 341-343 346-347 349-351 358 364 369 389 391 471-472 475 480 491 517-518}}
    {output 430 data_rsp_push_p5 {9-10 13 17 78 81 97 112 114-115 155 170-171 202 257 261 267 281 312 331 376 464 479 494 510 513-514}}
    {output 435 data_rsp_push_p5 {18 118 128 139 222-225 237-240 253-255 262 322 344 355 359 385-386 404-405 450 455 467 482 498 515 519}}
    {output 440 data_rsp_push_p5 {51 55 65 67-68 122 140-141 143 145 154 162 201 204 208 210 214 245 260 276 290-291 307 310 313 317-319 339-340 354 370 390 409-411 413-417 419 427 429-432 435 443-444 446-447}}
    {output 445 data_rsp_push_p5 {8 142 258 264-266 268-269 272 275 308-309 311 316 371 375 378-379 382-383 403 407-408 412 421-422 425-426 428 437 440-442 445 448 516}}
    {output 450 data_rsp_push_p5 {136 200 205 209 259 305 362 366 380 394-395 397-398 401-402 406 424 438}}
    {output 455 data_rsp_push_p5 {137-138 146 206-207 270-271 273 329 332-333 336-337 363 365 367 374 381 393 453}}
    {output 460 data_rsp_push_p5 {4 289 304 314 328 330 334 361 396 400 418 423 434 439}}
    {output 465 data_rsp_push_p5 {0 306 335 436 454}}
    {output 470 data_rsp_push_p5 {144 274 315 320 338 353 368 373 384 399 420 433 451-452}}
    {output 475 data_rsp_push_p5 {392 449}}
    {output 480 data_rsp_push_p5 {6-7 372 377}}
    {output 485 data_rsp_push_p5 {5}}
    {output 890 data_rsp_push_p5 {533}}
    {output 950 data_rsp_push_p5 {520-532}}
    {output 1105 data_rsp_push_valid_p5 {}}
    {output 360 data_wbb_data_p5 {126}}
    {output 365 data_wbb_data_p5 {96 111 127 276}}
    {output 370 data_wbb_data_p5 {95 110 167}}
    {output 375 data_wbb_data_p5 {91 106 316 320}}
    {output 380 data_wbb_data_p5 {3 84 86-88 90 94 97 101 103 105 109 112 121-122 125 139 153 168-171 184 199 280 285 300 308 311}}
    {output 385 data_wbb_data_p5 {83 85 98-100 102 128 150 154-155 157-160 164 166 175 196-197 279 293-295 532 547 563}}
    {output 390 data_wbb_data_p5 {123 149 151-152 156 165 193 195 198 211-212 227 236-237 241 243 253 305 420-421 451-452 523 526-527 530 537 541-542 545 557 561 568 572-573 576}}
    {output 395 data_wbb_data_p5 {75 89 93 104 107 148 162-163 172-174 180 191 216 262 275 290 306 310 552 556 560}}
    {output 400 data_wbb_data_p5 {124 181 229 233 249 257-258 260 281 296 327 520 533-534 538 548 553 564 569}}
    {output 405 data_wbb_data_p5 {80 92 108 120 135 147 194 217 221 224 232 238 254-255 263 267 298 314 391 413 415 549 565}}
    {output 410 data_wbb_data_p5 {142 146 177 185 187 189-190 213-215 222 225 228 230 242 244-247 256 259 261 277 282-283 291-292 307 312-313 331 360 387-388}}
    {output 415 data_wbb_data_p5 {1 113 183 223 231 239-240 248 251-252 286 289 297 299 301 304 315 317-319 342-344 346-348 350-351 358-359 362 364-367 389-390 409 411-412 416 424 433 468 521-522 524-525 529 535-536 539-540 544 550-551 554 559 566-567 570-571 575}}
    {output 420 data_wbb_data_p5 {2 76 79 114 116-118 130 133-134 136-138 140-141 143-144 161 176 178-179 186 188 219-220 234 250 266 284 321 325 341 349 352 356-357 361 363 405-407 410 422 428 453 455 475 479 481 495 555 581-582}}
    {output 425 data_wbb_data_p5 {73-74 77-78 81-82 203 206 235 278 287-288 302-303 309 326 339 345 376 385 395 414 440 450 514 528 543 558 574 577-578 583}}
    {output 430 data_wbb_data_p5 {145 182 192 323 386 403 408 418-419 423 449 478 493-494 496 511 519 531 546 562 579}}
    {output 435 data_wbb_data_p5 {72 115 119 129 131-132 204-205 207 209 218 226 265 268 272 274 324 328-330 332-333 336 340 354-355 371-375 377 380-383 404 434 454 469 471 473-474 477 480 483 485-486 490-491 499 501 507-510}}
    {output 440 data_wbb_data_p5 {264 322 369 426 430 435 439 442-443 446-447 458-459 461 465 467 472 476 489 492 504-506 512 580}}
    {output 445 data_wbb_data_p5 {200 269 273 399 438 444 462 466 470 488 502}}
    {output 450 data_wbb_data_p5 {201-202 210 270-271 334-335 337 378 393 396-397 400 427 429 431 445 457 464 517}}
    {output 455 data_wbb_data_p5 {4 338 353 368 392 394 398 401 425 460 482 487 498 503 518}}
    {output 460 data_wbb_data_p5 {0 370 384 402 448 500 515}}
    {output 465 data_wbb_data_p5 {5 7 208 379 417 432 437 463 484 497 516}}
    {output 470 data_wbb_data_p5 {456 513}}
    {output 475 data_wbb_data_p5 {436 441}}
    {output 480 data_wbb_data_p5 {6}}
    {output 835 data_wbb_data_p5 {8-13 15-47 56-71}}
    {output 840 data_wbb_data_p5 {14 48-55}}
    {output 1150 data_wbb_data_p5 {588}}
    {output 1185 data_wbb_data_p5 {589}}
    {output 1200 data_wbb_data_p5 {587}}
    {output 1230 data_wbb_data_p5 {586}}
    {output 1260 data_wbb_data_p5 {585}}
    {output 1290 data_wbb_data_p5 {584}}
    {input 890 ingress_wdb_rdata {8 16 26 32 40 50 56 64}}
    {input 900 ingress_wdb_rdata {9 24-25 57}}
    {input 905 ingress_wdb_rdata {10-11 27 33-35 58-59}}
    {input 915 ingress_wdb_rdata {41-42}}
    {input 920 ingress_wdb_rdata {43}}
    {input 925 ingress_wdb_rdata {17-23 48-49 52-54}}
    {input 930 ingress_wdb_rdata {12-13 28-29 36 44 51 55 60-61 66-68}}
    {input 935 ingress_wdb_rdata {14-15 30-31 37-39 62-63 65}}
    {input 940 ingress_wdb_rdata {69-71}}
    {input 945 ingress_wdb_rdata {45}}
    {input 950 ingress_wdb_rdata {46-47}}
    {input 960 ingress_wdb_rdata {1 5}}
    {input 970 ingress_wdb_rdata {3 6}}
    {input 975 ingress_wdb_rdata {0 2 7 72-76 79 82-89 91 93 96-104 107 111-120 123 128-141 143-144 146-148 150-166 168-179 182 184-185 187 189-190 192-199 201-205 207-210 213-215 217-226 228-235 238-240 242 244-252 254-261 263-275 277 281-285 287-288 290-292 296-300 302-303 305-308 310-316 321-322 324-330 332-337 340-341 343-384 386-398 400 402-412 416-424 426-439 441-444 446-450 453-467 471-474 476-478 482-487 490-494 496-509 511-558 560 562-583}}
    {input 985 ingress_wdb_rdata {4 77-78 81 90 92 94 105-106 108-109 121-122 124-125 145 149 183 188 200 280 342 385 401 414 425 440 445 451-452 469-470 480 488-489 510 559}}
    {input 990 ingress_wdb_rdata {80 95 110 126-127 142 167 180-181 186 191 206 211-212 216 227 236-237 241 243 253 262 276 278-279 286 289 293-295 301 304 309 317-320 323 331 338-339 399 413 415 468 475 479 481 495 561}}
    {input 530 mshr_data_fill {521}}
    {input 535 mshr_data_fill {520}}
    {input 550 mshr_data_fill {522-523}}
    {input 625 mshr_data_fill {532}}
    {input 680 mshr_data_fill {89 146 151 159 161 186-187 345 356}}
    {input 685 mshr_data_fill {18 29 32-33 42-43 47 58-59 63 77-78 80 82 90-91 94 96-97 101 106 117 122 124-128 139 142 152 157 160 175 180-181 188-192 195 199 296 304 312 320 331 334 337-338 340-341 347-348 351-353 362-364 367-368 370-372 375 378-384 389 464-466 475 480 483 495 499-504 507 512}}
    {input 690 mshr_data_fill {11 14 20-21 28 31 34-35 39-40 44-46 49-51 55 60-62 67 71 79 84 88 92 98-100 104-105 107 109 114 116 119 137 140-141 144 148-150 154 164 167 170-174 176 178-179 197-198 267 273 278-279 281 283 287-289 294 298-303 306 308-310 314-319 325-327 332 336 342 344 346 349-350 357 359-361 365-366 369 373 376 385-387 390-391 459-460 462 468 471 481 487 491-492 494 498 513 518}}
    {input 695 mshr_data_fill {24 26 48 70 165 194 269 277 282 284-285 291-293 472 478 506 509 514 517}}
    {input 705 mshr_data_fill {87 153 493}}
    {input 710 mshr_data_fill {17 54 64 73 75-76 81 95 103 108 111 118 120 123 131 133-136 138 145 147 155-156 168 182-184 223 295 307 311 328 330 333 343 354-355 358 377 395 402 408-409 416-417 432 436 439 444 448 451 457 474 476 484 488 496-497 510}}
    {input 715 mshr_data_fill {10 12-13 19 23 25 27 30 36 38 41 53 56-57 66 69 72 85-86 93 102 110 112-113 115 130 143 158 162-163 169 177 193 196 208-209 213 215-217 219 222 224-225 228 231-232 234-240 243-244 246-248 250-255 258-259 261-263 265-266 270-271 274 276 280 286 290 297 313 321 323-324 329 335 339 374 388 399-400 404-405 412-413 420 422 426-431 435 438 449-450 454-456 463 467 469 473 477 482 485 490 508 511 515 519}}
    {input 720 mshr_data_fill {65 129 226-227 275 397 403 407 423 434 442-443 453}}
    {input 725 mshr_data_fill {185}}
    {input 730 mshr_data_fill {74 132 166 461}}
    {input 735 mshr_data_fill {15 22 37 121 200-202 205 207 210 229 233 241 257 260 268 272 322 392-394 398 410 414 424 437 440 446 470 479 516}}
    {input 740 mshr_data_fill {16 68 211-212 214 218 220-221 230 242 256 264 305 401 415 418-419 447 458 489}}
    {input 750 mshr_data_fill {204}}
    {input 755 mshr_data_fill {0 4}}
    {input 760 mshr_data_fill {52 203 249 396 406 411 445 452 505}}
    {input 765 mshr_data_fill {6 8-9 83 421 425 486}}
    {input 770 mshr_data_fill {3 433}}
    {input 775 mshr_data_fill {1 7}}
    {input 780 mshr_data_fill {206}}
    {input 790 mshr_data_fill {245 441}}
    {input 825 mshr_data_fill {2 5}}
    {input 895 mshr_data_fill {524-529 531}}
    {input 915 mshr_data_fill {530}}
    {input 1030 pipe_data_cmd_p3 {26-30}}
    {input 1035 pipe_data_cmd_p3 {1-12}}
    {input 1060 pipe_data_cmd_p3 {86}}
    {input 1090 pipe_data_cmd_p3 {79-85}}
    {input 1095 pipe_data_cmd_p3 {0 20}}
    {input 1100 pipe_data_cmd_p3 {17}}
    {input 1115 pipe_data_cmd_p3 {19}}
    {input 1120 pipe_data_cmd_p3 {18}}
    {input 1145 pipe_data_cmd_p3 {16}}
    {input 1175 pipe_data_cmd_p3 {15 24}}
    {input 1180 pipe_data_cmd_p3 {13}}
    {input 1435 pipe_data_cmd_p3 {21}}
    {input 1440 pipe_data_cmd_p3 {23}}
    {input 1450 pipe_data_cmd_p3 {25 31}}
    {input 1460 pipe_data_cmd_p3 {22 32}}
    {input 1505 pipe_data_cmd_p3 {78}}
    {input 1520 pipe_data_cmd_p3 {75-76}}
    {input 1530 pipe_data_cmd_p3 {77}}
    {input 1600 pipe_data_cmd_p3 {41-48}}
    {input 1625 pipe_data_cmd_p3 {33-40 49-74}}
    {input 1700 pipe_data_cmd_p3 {14}}
    {input 1720 pipe_data_cmd_p3 {87}}
    {input 820 pipe_stall {}}
  }
  sfl_err_rec {
    {input 935 err_events {629}}
    {input 950 err_events {269}}
    {input 955 err_events {365}}
    {input 960 err_events {0-15 28-31 40-42 101-105 130-132 177 185-187 196-207 220-222 268 270-301 313-357 360-364 366-367 370-375 382-402 445 447-457 460-465 472-492 536-624 626 630-637 641-645 658-672 715 717}}
    {input 965 err_events {359}}
    {input 975 err_events {719}}
    {input 985 err_events {89}}
    {input 1015 err_events {181 183-184}}
    {input 1020 err_events {180 182 188-195 265 267 310 625 638-640 646-657 673-714}}
    {input 1025 err_events {16-27 32-39 43-85 87 208-219 223-264 302-309 311-312}}
    {input 1035 err_events {376-381 466-471}}
    {input 1040 err_events {88 266 368-369 493-494 534}}
    {input 1045 err_events {458-459 627-628}}
    {input 1050 err_events {86 403 444 535}}
    {input 1055 err_events {358 716}}
    {input 1060 err_events {446}}
    {input 1065 err_events {129}}
    {input 1070 err_events {495-524}}
    {input 1075 err_events {525-533 718}}
    {input 1085 err_events {404-443}}
    {input 1090 err_events {122-128}}
    {input 1165 err_events {91}}
    {input 1205 err_events {98-100 178}}
    {input 1215 err_events {179}}
    {input 1235 err_events {121}}
    {input 1245 err_events {175}}
    {input 1250 err_events {106-112 117}}
    {input 1255 err_events {90 120}}
    {input 1260 err_events {176}}
    {input 1270 err_events {92}}
    {input 1275 err_events {119}}
    {input 1285 err_events {113-116}}
    {input 1310 err_events {118}}
    {input 1315 err_events {95}}
    {input 1325 err_events {93}}
    {input 1340 err_events {148}}
    {input 1350 err_events {94}}
    {input 1360 err_events {96 140}}
    {input 1365 err_events {97 169}}
    {input 1375 err_events {143}}
    {input 1380 err_events {141-142 144-147 151}}
    {input 1385 err_events {133-139 149-150 152-168 170-174}}
    {output 970 err_regs_status {41}}
    {output 975 err_regs_status {5 21 40 100}}
    {output 980 err_regs_status {33 58 108}}
    {output 985 err_regs_status {65 102 123}}
    {output 990 err_regs_status {49 88 117-118}}
    {output 995 err_regs_status {3 24 45 83}}
    {output 1000 err_regs_status {6-7 10 19 23 30 51 68 78-79 93 96 111-112 126}}
    {output 1005 err_regs_status {0 2 8 17 39 46 53 62 91-92 101 109 124}}
    {output 1010 err_regs_status {1 15 35 37-38 42-43 59 72 74 76 94 99 104-106 110 125}}
    {output 1015 err_regs_status {54 84 120-121 130-131}}
    {output 1020 err_regs_status {11 22 34 85-87}}
    {output 1025 err_regs_status {16 27 32}}
    {output 1030 err_regs_status {12 26 44 52 71 80-82 90 95 98}}
    {output 1035 err_regs_status {9 14 18 25 48 56-57 61 63 70 73 119 128}}
    {output 1040 err_regs_status {28 50 66 69 75 77 97 103}}
    {output 1045 err_regs_status {29 47 60 127}}
    {output 1050 err_regs_status {36 89 122}}
    {output 1055 err_regs_status {31 67 107}}
    {output 1060 err_regs_status {55 129}}
    {output 1070 err_regs_status {20 64}}
    {output 1075 err_regs_status {115}}
    {output 1080 err_regs_status {13 116}}
    {output 1085 err_regs_status {4}}
    {output 1095 err_regs_status {113-114}}
    {input 775 regs_err_ctrl {17}}
    {input 790 regs_err_ctrl {2 13}}
    {input 810 regs_err_ctrl {5 8}}
    {input 820 regs_err_ctrl {6-7 12}}
    {input 830 regs_err_ctrl {1 4 9-11}}
    {input 875 regs_err_ctrl {3}}
    {input 975 regs_err_ctrl {15}}
    {input 990 regs_err_ctrl {0 14}}
    {input 1100 regs_err_ctrl {19}}
    {input 1115 regs_err_ctrl {30}}
    {input 1140 regs_err_ctrl {18}}
    {input 1165 regs_err_ctrl {22 25 29}}
    {input 1170 regs_err_ctrl {24 26-28}}
    {input 1175 regs_err_ctrl {23}}
    {input 1180 regs_err_ctrl {16}}
    {input 1185 regs_err_ctrl {21}}
    {input 1205 regs_err_ctrl {20}}
  }
  sfl_ingress {
    {input 805 data_ingress_wdb_free_p5 {0}}
    {input 815 data_ingress_wdb_free_p5 {1 4-5}}
    {input 820 data_ingress_wdb_free_p5 {2}}
    {input 825 data_ingress_wdb_free_p5 {3}}
    {input 970 data_ingress_wdb_read_p4 {0-4}}
    {input 1090 data_ingress_wdb_read_p4 {5}}
    {output 935 ingress_err_event {86}}
    {output 945 ingress_err_event {88}}
    {output 955 ingress_err_event {16-27 32-39 43-85 87}}
    {output 1000 ingress_err_event {89}}
    {output 1020 ingress_err_event {0-15 28-31 40-42}}
    {output 540 ingress_maint_op_taken {}}
    {output 705 ingress_mshr_wdb_grant {}}
    {output 720 ingress_pipe_op_p0 {64}}
    {output 750 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {output 760 ingress_pipe_op_p0 {69-71 78-81}}
    {output 775 ingress_pipe_op_p0 {110-135}}
    {output 785 ingress_pipe_op_p0 {138}}
    {output 790 ingress_pipe_op_p0 {137}}
    {output 795 ingress_pipe_op_p0 {136}}
    {output 835 ingress_pipe_op_p0 {141}}
    {output 860 ingress_pipe_op_p0 {94-100 140 142}}
    {output 865 ingress_pipe_op_p0 {102-108}}
    {output 875 ingress_pipe_op_p0 {143}}
    {output 880 ingress_pipe_op_p0 {101}}
    {output 885 ingress_pipe_op_p0 {54-55 109}}
    {output 895 ingress_pipe_op_p0 {144}}
    {output 910 ingress_pipe_op_p0 {3}}
    {output 915 ingress_pipe_op_p0 {29 50-51 139}}
    {output 920 ingress_pipe_op_p0 {28 30-49 52-53}}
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
    {output 1895 ingress_pipe_stall_req {}}
    {output 905 ingress_req_err_event {88}}
    {output 925 ingress_req_err_event {86}}
    {output 960 ingress_req_err_event {8-10 16-27 43-84}}
    {output 1005 ingress_req_err_event {89}}
    {output 1020 ingress_req_err_event {0-7 11-15 28-42 85 87}}
    {output 990 ingress_wdb_rdata {80 95 110 126-127 142 167 180-181 186 191 206 211-212 216 227 236-237 241 243 253 262 276 278-279 286 289 293-295 301 304 309 317-320 323 331 338-339 399 413 415 468 475 479 481 495 561}}
    {output 995 ingress_wdb_rdata {4 77-78 81 90 92 94 105-106 108-109 121-122 124-125 145 149 183 188 200 280 342 385 401 414 425 440 445 451-452 469-470 480 488-489 510 559}}
    {output 1005 ingress_wdb_rdata {0 2 7 72-76 79 82-89 91 93 96-104 107 111-120 123 128-141 143-144 146-148 150-166 168-179 182 184-185 187 189-190 192-199 201-205 207-210 213-215 217-226 228-235 238-240 242 244-252 254-261 263-275 277 281-285 287-288 290-292 296-300 302-303 305-308 310-316 321-322 324-330 332-337 340-341 343-384 386-398 400 402-412 416-424 426-439 441-444 446-450 453-467 471-474 476-478 482-487 490-494 496-509 511-558 560 562-583}}
    {output 1010 ingress_wdb_rdata {3 6}}
    {output 1020 ingress_wdb_rdata {1 5}}
    {output 1030 ingress_wdb_rdata {47}}
    {output 1035 ingress_wdb_rdata {45-46}}
    {output 1040 ingress_wdb_rdata {70-71}}
    {output 1045 ingress_wdb_rdata {14-15 30-31 38-39 62-63 65 69}}
    {output 1050 ingress_wdb_rdata {12-13 28-29 36-37 44 60-61 66-68}}
    {output 1055 ingress_wdb_rdata {18-19 22-23 48-49 51-55}}
    {output 1060 ingress_wdb_rdata {17 20-21 43}}
    {output 1065 ingress_wdb_rdata {41-42}}
    {output 1075 ingress_wdb_rdata {11 27 34-35 58}}
    {output 1080 ingress_wdb_rdata {9-10 24-25 33 57 59}}
    {output 1090 ingress_wdb_rdata {8 16 26 32 40 50 56 64}}
    {input 830 maint_ingress_init_done {}}
    {input 420 maint_ingress_op {12 20 56}}
    {input 425 maint_ingress_op {19 27 58}}
    {input 430 maint_ingress_op {57}}
    {input 440 maint_ingress_op {13-15 21-23}}
    {input 445 maint_ingress_op {16-18 24-26}}
    {input 470 maint_ingress_op {4 7-8}}
    {input 475 maint_ingress_op {11}}
    {input 485 maint_ingress_op {5-6 9}}
    {input 495 maint_ingress_op {10}}
    {input 1055 maint_ingress_op {0-3 28-55}}
    {input 550 maint_ingress_op_valid {}}
    {input 775 mshr_ingress_wdb_free {3}}
    {input 780 mshr_ingress_wdb_free {2}}
    {input 785 mshr_ingress_wdb_free {1 4}}
    {input 795 mshr_ingress_wdb_free {5}}
    {input 805 mshr_ingress_wdb_free {0}}
    {input 745 mshr_ingress_wdb_read {5}}
    {input 1100 mshr_ingress_wdb_read {3}}
    {input 1105 mshr_ingress_wdb_read {0-2 4}}
    {input 660 pipe_ingress_hold {}}
    {input 675 pipe_ingress_outcome_p3 {13-14}}
    {input 685 pipe_ingress_outcome_p3 {12 15}}
    {input 695 pipe_ingress_outcome_p3 {11}}
    {input 935 pipe_ingress_outcome_p3 {16}}
    {input 1040 pipe_ingress_outcome_p3 {8}}
    {input 1245 pipe_ingress_outcome_p3 {0}}
    {input 1280 pipe_ingress_outcome_p3 {1}}
    {input 1295 pipe_ingress_outcome_p3 {2-3}}
    {input 1300 pipe_ingress_outcome_p3 {6}}
    {input 1310 pipe_ingress_outcome_p3 {10}}
    {input 1320 pipe_ingress_outcome_p3 {7}}
    {input 1340 pipe_ingress_outcome_p3 {5}}
    {input 1345 pipe_ingress_outcome_p3 {4}}
    {input 1360 pipe_ingress_outcome_p3 {9}}
    {input 820 pipe_stall {}}
    {input 465 wake {3-4 19-20 35-36 51-52}}
    {input 470 wake {5-6 12 21-22 28 37-38 44 53-54 60}}
    {input 475 wake {14 30 46 62}}
    {input 480 wake {7-8 13 15-16 18 23-24 29 31-32 34 39-40 45 47-48 55-56 61 63-64}}
    {input 485 wake {9-10 17 25-27 33 41-43 49-50 57-59 65-66}}
    {input 490 wake {11}}
    {input 515 wake {118}}
    {input 520 wake {116}}
    {input 525 wake {84 115}}
    {input 530 wake {67 76 78-79 85-86 99-100 117 119 121}}
    {input 535 wake {77 80 83 101 120}}
    {input 540 wake {70 87-88 108}}
    {input 545 wake {68 89 102-104}}
    {input 550 wake {69 71 73 75 81 94 96 105 110-112 114 127}}
    {input 555 wake {74 92-93 95 109 113 122}}
    {input 560 wake {72 90 97 106-107}}
    {input 565 wake {91 124}}
    {input 570 wake {82 98 128-130}}
    {input 575 wake {125-126}}
    {input 600 wake {123}}
    {input 705 wake {1}}
    {input 910 wake {2}}
    {input 1480 wake {0}}
  }
  sfl_maint {
    {input 605 cfg_live {66}}
    {input 635 cfg_live {68}}
    {input 665 cfg_live {65}}
    {input 675 cfg_live {64}}
    {input 695 cfg_live {67 70}}
    {input 710 cfg_live {69}}
    {input 855 cfg_live {32-33 48-51 56 59}}
    {input 860 cfg_live {35 38 40-41 43 46 58}}
    {input 865 cfg_live {57}}
    {input 885 cfg_live {34 52-53 60}}
    {input 890 cfg_live {16 19 36-37 39 42 44-45 54-55 61-63}}
    {input 895 cfg_live {0-1 3 6 8-9 11 17-18 24-27 47}}
    {input 900 cfg_live {14}}
    {input 920 cfg_live {21}}
    {input 925 cfg_live {2 4-5 10 13 20 22-23 28-29}}
    {input 930 cfg_live {7 12 15 30-31}}
    {input 1445 ingress_maint_op_taken {}}
    {output 1155 maint_ingress_init_done {}}
    {output 925 maint_ingress_op {0-3 28-55}}
    {output 1485 maint_ingress_op {10}}
    {output 1495 maint_ingress_op {5-6 9}}
    {output 1510 maint_ingress_op {7-8 11}}
    {output 1515 maint_ingress_op {4}}
    {output 1535 maint_ingress_op {16 18 24 26}}
    {output 1540 maint_ingress_op {13 15 17 21 23 25}}
    {output 1545 maint_ingress_op {14 22}}
    {output 1550 maint_ingress_op {57}}
    {output 1555 maint_ingress_op {19 27 58}}
    {output 1560 maint_ingress_op {12 20}}
    {output 1565 maint_ingress_op {56}}
    {output 1430 maint_ingress_op_valid {}}
    {output 1015 maint_pred_flush {0-1}}
    {output 1045 maint_pred_flush {2}}
    {output 1275 maint_sampler_rotate {}}
    {output 980 maint_status {40}}
    {output 1000 maint_status {38}}
    {output 1005 maint_status {36}}
    {output 1020 maint_status {34}}
    {output 1035 maint_status {0}}
    {output 1040 maint_status {1 21 37}}
    {output 1050 maint_status {31}}
    {output 1055 maint_status {20 22 24-25 27 30}}
    {output 1060 maint_status {2-5 18 23 28}}
    {output 1065 maint_status {26 29 35}}
    {output 1070 maint_status {32-33}}
    {output 1080 maint_status {9 11-17}}
    {output 1085 maint_status {6-8 10 19}}
    {output 1885 maint_status {39}}
    {input 1065 pipe_maint_outcome_p3 {19}}
    {input 1135 pipe_maint_outcome_p3 {3-6}}
    {input 1180 pipe_maint_outcome_p3 {2}}
    {input 1200 pipe_maint_outcome_p3 {1}}
    {input 1255 pipe_maint_outcome_p3 {0}}
    {input 1265 pipe_maint_outcome_p3 {18}}
    {input 1410 pipe_maint_outcome_p3 {16}}
    {input 1490 pipe_maint_outcome_p3 {7}}
    {input 1555 pipe_maint_outcome_p3 {17}}
    {input 1650 pipe_maint_outcome_p3 {14}}
    {input 1660 pipe_maint_outcome_p3 {15}}
    {input 1670 pipe_maint_outcome_p3 {8 10-12}}
    {input 1675 pipe_maint_outcome_p3 {9 13}}
    {input 1020 pred_init_done {}}
    {input 995 pred_maint_flush_done {}}
    {input 800 regs_maint_cmd {6-7}}
    {input 805 regs_maint_cmd {8}}
    {input 815 regs_maint_cmd {9}}
    {input 995 regs_maint_cmd {16}}
    {input 1005 regs_maint_cmd {10-13 15 17}}
    {input 1010 regs_maint_cmd {14}}
    {input 1015 regs_maint_cmd {4-5}}
    {input 1020 regs_maint_cmd {18-21 23-42 44-57}}
    {input 1025 regs_maint_cmd {22 43 58-59}}
    {input 1060 regs_maint_cmd {60-61}}
    {input 1065 regs_maint_cmd {63}}
    {input 1075 regs_maint_cmd {62}}
    {input 1205 regs_maint_cmd {64}}
    {input 1335 regs_maint_cmd {2}}
    {input 1355 regs_maint_cmd {0}}
    {input 1365 regs_maint_cmd {3}}
    {input 1380 regs_maint_cmd {1}}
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
    {input 465 wbb_tracker_freed {0-1 16-17 32-33 48-49}}
    {input 470 wbb_tracker_freed {2-3 9 18-19 25 34-35 41 50-51 57}}
    {input 475 wbb_tracker_freed {11 27 43 59}}
    {input 480 wbb_tracker_freed {4-5 10 12-13 15 20-21 26 28-29 31 36-37 42 44-45 52-53 58 60-61}}
    {input 485 wbb_tracker_freed {6-7 14 22-24 30 38-40 46-47 54-56 62-63}}
    {input 490 wbb_tracker_freed {8}}
  }
  sfl_mshr {
    {input 1165 axi_mshr_read_req_ready {}}
    {input 270 axi_mshr_read_rsp {522}}
    {input 300 axi_mshr_read_rsp {524}}
    {input 315 axi_mshr_read_rsp {521}}
    {input 340 axi_mshr_read_rsp {526}}
    {input 350 axi_mshr_read_rsp {525}}
    {input 365 axi_mshr_read_rsp {523}}
    {input 1115 axi_mshr_read_rsp {0}}
    {input 1150 axi_mshr_read_rsp {1-6}}
    {input 1180 axi_mshr_read_rsp {447-520}}
    {input 1185 axi_mshr_read_rsp {7-446}}
    {input 280 axi_mshr_read_rsp_valid {}}
    {input 1220 data_mshr_fill_ready {}}
    {input 1275 ingress_mshr_wdb_grant {}}
    {input 890 ingress_wdb_rdata {8 16 26 32 40 50 56 64}}
    {input 900 ingress_wdb_rdata {9 24-25 57}}
    {input 905 ingress_wdb_rdata {10-11 27 33-35 58-59}}
    {input 915 ingress_wdb_rdata {41-42}}
    {input 920 ingress_wdb_rdata {43}}
    {input 925 ingress_wdb_rdata {17-23 48-49 52-54}}
    {input 930 ingress_wdb_rdata {12-13 28-29 36 44 51 55 60-61 66-68}}
    {input 935 ingress_wdb_rdata {14-15 30-31 37-39 62-63 65}}
    {input 940 ingress_wdb_rdata {69-71}}
    {input 945 ingress_wdb_rdata {45}}
    {input 950 ingress_wdb_rdata {46-47}}
    {input 960 ingress_wdb_rdata {1 5}}
    {input 970 ingress_wdb_rdata {3 6}}
    {input 975 ingress_wdb_rdata {0 2 7 72-76 79 82-89 91 93 96-104 107 111-120 123 128-141 143-144 146-148 150-166 168-179 182 184-185 187 189-190 192-199 201-205 207-210 213-215 217-226 228-235 238-240 242 244-252 254-261 263-275 277 281-285 287-288 290-292 296-300 302-303 305-308 310-316 321-322 324-330 332-337 340-341 343-384 386-398 400 402-412 416-424 426-439 441-444 446-450 453-467 471-474 476-478 482-487 490-494 496-509 511-558 560 562-583}}
    {input 985 ingress_wdb_rdata {4 77-78 81 90 92 94 105-106 108-109 121-122 124-125 145 149 183 188 200 280 342 385 401 414 425 440 445 451-452 469-470 480 488-489 510 559}}
    {input 990 ingress_wdb_rdata {80 95 110 126-127 142 167 180-181 186 191 206 211-212 216 227 236-237 241 243 253 262 276 278-279 286 289 293-295 301 304 309 317-320 323 331 338-339 399 413 415 468 475 479 481 495 561}}
    {output 1070 mshr_any_free {}}
    {output 805 mshr_axi_read_req {12 26-28 39 46}}
    {output 810 mshr_axi_read_req {0-11 13-25 29-38 40-41}}
    {output 820 mshr_axi_read_req {42-45 47}}
    {output 1130 mshr_axi_read_req_valid {}}
    {output 250 mshr_axi_read_rsp_ready {}}
    {output 1065 mshr_data_fill {530}}
    {output 1085 mshr_data_fill {524-529 531}}
    {output 1155 mshr_data_fill {2 5}}
    {output 1190 mshr_data_fill {245 441}}
    {output 1200 mshr_data_fill {206}}
    {output 1205 mshr_data_fill {1}}
    {output 1210 mshr_data_fill {3 7 433}}
    {output 1215 mshr_data_fill {6 8 83 425}}
    {output 1220 mshr_data_fill {9 203 249 396 406 411 421 445 452 486 505}}
    {output 1225 mshr_data_fill {4 52}}
    {output 1230 mshr_data_fill {0 204}}
    {output 1240 mshr_data_fill {68 212 214 218 220 264 415 418-419 447 458 489}}
    {output 1245 mshr_data_fill {15-16 22 37 200-202 205 207 210-211 221 229-230 241-242 256-257 260 268 272 305 322 393-394 398 401 410 414 437 440 446 470 479 516}}
    {output 1250 mshr_data_fill {74 121 132 166 233 392 424 461}}
    {output 1255 mshr_data_fill {185}}
    {output 1260 mshr_data_fill {129 397}}
    {output 1265 mshr_data_fill {10 12 19 23 25 27 30 36 38 41 53 56-57 65-66 69 72 86 102 112-113 115 130 143 158 162-163 169 177 193 196 208-209 213 216-217 219 226-227 231-232 235-240 243-244 246 248 250-255 258-259 261-263 265 270-271 274-275 280 290 297 321 323 339 374 388 399-400 403-404 407 412-413 422-423 426-427 429-431 434-435 438 442-443 449-450 453-454 456 463 467 469 473 482 485 490 511 515 519}}
    {output 1270 mshr_data_fill {13 17 54 64 73 75-76 81 85 93 95 103 108 110-111 118 123 131 133-136 138 156 168 182-184 215 222-225 228 234 247 266 276 286 295 307 313 324 328-330 333 335 343 355 358 377 395 402 405 408 416-417 420 428 432 436 439 444 448 451 455 457 474 476-477 484 488 496-497 508}}
    {output 1275 mshr_data_fill {87 120 145 147 153 155 311 354 409 493 510}}
    {output 1285 mshr_data_fill {48 70 165 194 269 277 285 291-293 478 509 517}}
    {output 1290 mshr_data_fill {11 14 20-21 24 26 28 34-35 39-40 44-45 49 51 55 60-61 67 71 84 88 92 98 100 105 107 109 114 116 137 140-141 144 148 150 154 164 167 170-171 173 176 178-179 197-198 267 273 278-279 281-284 287-289 294 298-303 306 308-310 314-319 332 336 342 344 346 349-350 357 359-361 365 369 373 376 385-387 390-391 459-460 468 471-472 481 487 491-492 494 506 513-514 518}}
    {output 1295 mshr_data_fill {18 29 31-33 42-43 46-47 50 58-59 62-63 77-80 82 90-91 94 96-97 99 101 104 106 117 119 122 124-127 139 142 149 152 157 160 172 174-175 180-181 188-192 195 199 296 304 320 325-327 331 334 337-338 340-341 347-348 352 362-364 366-367 370-372 375 378-381 384 389 462 464-466 475 480 483 495 498-504 507 512}}
    {output 1300 mshr_data_fill {89 128 146 151 159 161 186-187 312 345 351 353 356 368 382-383}}
    {output 1360 mshr_data_fill {532}}
    {output 1430 mshr_data_fill {522-523}}
    {output 1450 mshr_data_fill {520-521}}
    {output 1380 mshr_freed {56}}
    {output 1405 mshr_freed {58}}
    {output 1410 mshr_freed {15 31 59 62-63}}
    {output 1415 mshr_freed {57 61}}
    {output 1420 mshr_freed {5 23-24 30}}
    {output 1425 mshr_freed {7 25-26 39-40 42 46 55}}
    {output 1430 mshr_freed {4 6 8 14 27-29 38 43-45 47 60}}
    {output 1435 mshr_freed {1-2 22 36-37}}
    {output 1440 mshr_freed {3 20-21 35 41}}
    {output 1445 mshr_freed {10 13 16 34 53}}
    {output 1450 mshr_freed {0 9 12 18-19 32-33 54}}
    {output 1455 mshr_freed {11 17 48 50 52}}
    {output 1460 mshr_freed {49}}
    {output 1465 mshr_freed {51}}
    {output 1180 mshr_ingress_wdb_free {0}}
    {output 1185 mshr_ingress_wdb_free {5}}
    {output 1195 mshr_ingress_wdb_free {1 4}}
    {output 1200 mshr_ingress_wdb_free {2}}
    {output 1205 mshr_ingress_wdb_free {3}}
    {output 875 mshr_ingress_wdb_read {4}}
    {output 880 mshr_ingress_wdb_read {0-3}}
    {output 1235 mshr_ingress_wdb_read {5}}
    {output 1890 mshr_pipe_free_count {0}}
    {output 1910 mshr_pipe_free_count {2 5}}
    {output 1935 mshr_pipe_free_count {1 3}}
    {output 1940 mshr_pipe_free_count {4}}
    {output 1950 mshr_pipe_free_count {6}}
    {output 1015 mshr_pipe_free_index {1}}
    {output 1025 mshr_pipe_free_index {2}}
    {output 1045 mshr_pipe_free_index {0}}
    {output 1075 mshr_pipe_free_index {3}}
    {output 1105 mshr_pipe_free_index {5}}
    {output 1110 mshr_pipe_free_index {4}}
    {output 990 mshr_pipe_join_ok_p3 {}}
    {output 125 mshr_pipe_lookup_p1 {22}}
    {output 155 mshr_pipe_lookup_p1 {20}}
    {output 200 mshr_pipe_lookup_p1 {21}}
    {output 210 mshr_pipe_lookup_p1 {19}}
    {output 255 mshr_pipe_lookup_p1 {18}}
    {output 265 mshr_pipe_lookup_p1 {17}}
    {output 295 mshr_pipe_lookup_p1 {16}}
    {output 525 mshr_pipe_lookup_p1 {6}}
    {output 535 mshr_pipe_lookup_p1 {3}}
    {output 540 mshr_pipe_lookup_p1 {1 12 14}}
    {output 545 mshr_pipe_lookup_p1 {2 5 11}}
    {output 550 mshr_pipe_lookup_p1 {0 13 15}}
    {output 555 mshr_pipe_lookup_p1 {4 8-10}}
    {output 560 mshr_pipe_lookup_p1 {7}}
    {output 965 mshr_rsp_fill_push {0-532}}
    {output 1025 mshr_rsp_fill_push {533}}
    {output 1135 mshr_rsp_fill_push_valid {}}
    {input 110 pipe_mshr_check_p3 {43}}
    {input 155 pipe_mshr_check_p3 {45}}
    {input 160 pipe_mshr_check_p3 {44}}
    {input 195 pipe_mshr_check_p3 {48}}
    {input 200 pipe_mshr_check_p3 {46}}
    {input 230 pipe_mshr_check_p3 {47}}
    {input 315 pipe_mshr_check_p3 {16 23 38}}
    {input 320 pipe_mshr_check_p3 {20 26 29}}
    {input 325 pipe_mshr_check_p3 {11 17-18 21 34 39-41}}
    {input 330 pipe_mshr_check_p3 {1 4 8-9 12 14 27-28 33}}
    {input 335 pipe_mshr_check_p3 {2-3 5 7 13 15 19 35}}
    {input 340 pipe_mshr_check_p3 {10 22 37}}
    {input 345 pipe_mshr_check_p3 {24 30-31 42}}
    {input 350 pipe_mshr_check_p3 {25 32}}
    {input 355 pipe_mshr_check_p3 {6 36}}
    {input 365 pipe_mshr_check_p3 {0}}
    {input 890 pipe_mshr_cmd_p3 {17}}
    {input 955 pipe_mshr_cmd_p3 {44 46 48 53 55 62 68}}
    {input 960 pipe_mshr_cmd_p3 {31 38-39 41-42 47 49-52 54 56 58-61 63-66 69-72}}
    {input 965 pipe_mshr_cmd_p3 {32-35 37 40 43 45 57 67}}
    {input 970 pipe_mshr_cmd_p3 {36}}
    {input 985 pipe_mshr_cmd_p3 {30}}
    {input 1010 pipe_mshr_cmd_p3 {24-25 28-29}}
    {input 1015 pipe_mshr_cmd_p3 {23 26-27}}
    {input 1030 pipe_mshr_cmd_p3 {0-4}}
    {input 1035 pipe_mshr_cmd_p3 {5-16}}
    {input 1220 pipe_mshr_cmd_p3 {21}}
    {input 1225 pipe_mshr_cmd_p3 {20 74}}
    {input 1230 pipe_mshr_cmd_p3 {19 22 78}}
    {input 1235 pipe_mshr_cmd_p3 {18 77}}
    {input 1240 pipe_mshr_cmd_p3 {76 79}}
    {input 1245 pipe_mshr_cmd_p3 {73}}
    {input 1255 pipe_mshr_cmd_p3 {75}}
    {input 1435 pipe_mshr_cmd_p3 {80}}
    {input 635 pipe_mshr_lookup_p1 {0}}
    {input 640 pipe_mshr_lookup_p1 {7}}
    {input 645 pipe_mshr_lookup_p1 {2 6}}
    {input 650 pipe_mshr_lookup_p1 {1 3}}
    {input 655 pipe_mshr_lookup_p1 {4}}
    {input 660 pipe_mshr_lookup_p1 {5}}
    {input 785 pipe_mshr_lookup_p1 {50}}
    {input 910 pipe_mshr_lookup_p1 {10}}
    {input 920 pipe_mshr_lookup_p1 {23 43}}
    {input 925 pipe_mshr_lookup_p1 {19 21 40}}
    {input 930 pipe_mshr_lookup_p1 {16}}
    {input 935 pipe_mshr_lookup_p1 {17 20 27 46}}
    {input 940 pipe_mshr_lookup_p1 {8 18 29 32 36 47}}
    {input 945 pipe_mshr_lookup_p1 {15 22 25 28 33 37 49}}
    {input 950 pipe_mshr_lookup_p1 {12-13 45 48}}
    {input 955 pipe_mshr_lookup_p1 {9 14 30}}
    {input 960 pipe_mshr_lookup_p1 {24 38-39}}
    {input 965 pipe_mshr_lookup_p1 {26 31 35 41}}
    {input 970 pipe_mshr_lookup_p1 {11 34 42 44}}
    {input 1055 rsp_mshr_fill_freed {}}
  }
  sfl_partition_ctrl {
    {input 230 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4}}
    {input 655 cfg {76}}
    {input 665 cfg {72 74 104-105 280}}
    {input 675 cfg {312}}
    {input 680 cfg {5 56 152}}
    {input 685 cfg {73 75 88-89 93 248}}
    {input 690 cfg {90 107 120-121 155-156 249 281}}
    {input 695 cfg {185 477 504 540}}
    {input 700 cfg {40 80 91-92 241 282 313 472}}
    {input 705 cfg {81 94 153 216 250-251 271-272 473}}
    {input 710 cfg {6 79 106 124 136 154 168 190 232-234 252-253 255 285 328 364 396 480}}
    {input 715 cfg {57 59-60 114 137 140 147 186 236-237 267 314 332 479 522-523}}
    {input 720 cfg {58 78 82 95-97 129 172 184 188 202 284 286 288 334 411 474-475 505 536-537}}
    {input 725 cfg {65 68 108 110 122-123 139 187 239-240 283 287 291 315 333 376 393 478}}
    {input 730 cfg {7 41 67 77 83 125 138 169 171 191-192 217 220-222 235 238 242 254 299 363 377 392 491 507 509-510 520-521 524 538}}
    {input 735 cfg {112 141 144-146 223 292 322 329 344-345 349 361-362 394 397-398 483 541}}
    {input 740 cfg {63 98-99 109 111 113 158-159 170 189 200-201 208 218 264 335 360 378 399 440 446 542}}
    {input 745 cfg {64 66 100 115 128 130-131 157 224 265 275 289-290 296 382-383 408 410 460 476 506}}
    {input 750 cfg {43 61 69 101 143 174-175 203-204 266 268 273-274 297 320-321 323 331 384 409 412 416 427 432 445 456-457 481 511 525 527 539}}
    {input 755 cfg {42 44 62 142 160 162 173 206 228 256 269-270 293 298 318 330 346 365-367 402 458 482 488-489 493 512 530}}
    {input 760 cfg {161 176 205 225 348 380-381 441 447 490 494 528 543 546}}
    {input 765 cfg {127 177 194 207 219 258 316 337-339 350-351 414-415 484 508 526 529 532 547-548}}
    {input 770 cfg {48 70 84 209 257 259 276 336 379 395 403 417 428 433 462}}
    {input 775 cfg {45 50 126 163 226 353-354 368-369 400 413 424-425 430-431 434 461}}
    {input 780 cfg {52 86 102 229 260 301-302 319 347 352 435 442 444 459 513 533}}
    {input 785 cfg {10 14 18 22 26 30 38 85 164 227 243-244 303-305 317 355 463-464 496 514}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 116 178 261 277 294 385 426 465 497-499 531}}
    {input 795 cfg {46 87 117 195-196 300 386 401 406 429 448-451 534 544}}
    {input 800 cfg {47 49 132 148 150 180-181 230 278 306 387 405 418 443 492 545}}
    {input 805 cfg {54 179 193 210-213 295 307 370 407 549}}
    {input 810 cfg {11 15 19 23 27 31 35 39 53 118 133 165 197 263 373-374 550}}
    {input 815 cfg {9 13 17 21 25 29 33 37 51 182 404 419}}
    {input 820 cfg {134 166 198 245 325 388-389 466-467 516 535}}
    {input 825 cfg {151 199 214 231 324 326 356 372 495}}
    {input 830 cfg {149 262 279 422 515}}
    {input 835 cfg {55 71 420 423 468 551}}
    {input 840 cfg {246 308 375 438 485 517}}
    {input 845 cfg {371 436-437 469 487}}
    {input 850 cfg {103 309 390 421 439 500-501}}
    {input 855 cfg {119 167 470}}
    {input 860 cfg {340 486 766-767 769 798-799 801}}
    {input 865 cfg {183 215 327 341 358 454 638-639 641 750-751 753 772 782-783 785 804}}
    {input 870 cfg {247 357 622-623 625 644 756 788}}
    {input 875 cfg {310 502 559 574-575 577 591 606-607 609 628 654-655 657 702-703 705 719 734-735 737}}
    {input 880 cfg {135 343 452 558 561 582 590 593 603-604 608 610 613-615 660 670-671 673 686-687 689 718 721 761 793}}
    {input 885 cfg {453 555-556 560 562 565-567 571-572 576 578 581 583 587-588 592 594 597-599 635-636 640 642 645-647 676 683-684 688 690 693-695 699-700 704 706 709-711 715-716 720 722 725-727 731-732 736 738 741-743 745 760 762-765 768 770-771 773-775 777 792 794-797 800 802-803 805-807}}
    {input 890 cfg {518 580 612 619-620 624 626 629-634 637 643 708 740 744 746-749 752 754-755 757-759 776 778-781 784 786-787 789-791}}
    {input 895 cfg {311 391 455 564 569 596 601 616-618 621 627 651-652 656 658 661-663 692 697 724 729}}
    {input 900 cfg {359 553 568 570 573 579 585 600 602 605 611 648-650 653 659 667-668 672 674 677-679 681 696 698 701 707 713 728 730 733 739}}
    {input 905 cfg {342 552 554 557 563 584 586 589 595 664-666 669 675 680 682 685 691 712 714 717 723}}
    {input 915 cfg {503}}
    {input 920 cfg {471}}
    {input 925 cfg {519}}
    {input 940 cfg {0}}
    {output 405 part_flags {22}}
    {output 420 part_flags {52}}
    {output 425 part_flags {50}}
    {output 430 part_flags {20}}
    {output 435 part_flags {18 36 48}}
    {output 440 part_flags {34 56}}
    {output 445 part_flags {16}}
    {output 450 part_flags {55}}
    {output 455 part_flags {21 38 40 54 58 62}}
    {output 460 part_flags {19 60}}
    {output 465 part_flags {37 46 53}}
    {output 470 part_flags {23-24 35 42 44}}
    {output 475 part_flags {51}}
    {output 480 part_flags {32 39}}
    {output 485 part_flags {17 26 28 45}}
    {output 490 part_flags {41 43 61}}
    {output 495 part_flags {29 33 57 59}}
    {output 500 part_flags {27 30 49}}
    {output 505 part_flags {25 47}}
    {output 510 part_flags {63}}
    {output 515 part_flags {31}}
    {output 660 part_flags {7}}
    {output 680 part_flags {15}}
    {output 690 part_flags {4}}
    {output 695 part_flags {1-2}}
    {output 700 part_flags {0 3 6}}
    {output 705 part_flags {14}}
    {output 720 part_flags {13}}
    {output 735 part_flags {5}}
    {output 740 part_flags {9-10}}
    {output 745 part_flags {8}}
    {output 755 part_flags {12}}
    {output 760 part_flags {11}}
    {output 1040 part_regs_misses {9}}
    {output 1045 part_regs_misses {41 73 105 137 169 201 233}}
    {output 1050 part_regs_misses {16 70 198 208 285 326 336 349 413 445 454 464 509}}
    {output 1055 part_regs_misses {0 21-22 29 61 64 93 125 128 157 189 192 213-214 221 253 256 288 317 320 341-342 352 381 384 416 448 457 469-470 477}}
    {output 1060 part_regs_misses {14 32 78 96 110 142 160 206 224 270 302 329 334 366 398 462 480 488 501}}
    {output 1065 part_regs_misses {3 5 8 17 20 28 46 48-49 69 72 81 92 102 133 136 145 156 165 174 188 195 197 200 209 212 220 230 238 240 261 264 273 284 293 305 316 323 325 328 337 340 348 357-358 368-369 380 389 392 401 412 424 430 451 453 456 465 468 476 486 494 497 502}}
    {output 1070 part_regs_misses {6 23-24 27 31 37 40 53-54 60 80 87-88 95 101 104 113 124 134 144 151-152 159 168 177 215-216 219 223 229 232 241 245-246 252 262 272 278-280 287 296 311-312 343-344 347 351 360 373-374 376 390 400 406-408 415 421 440 444 471-472 475 479 485 489 496 510}}
    {output 1075 part_regs_misses {7 10-11 30 43 55-56 63 75 85-86 94 107 119-120 127 139 149-150 158 183-184 191 199 202-203 222 247-248 255 265 267 277 286 299 319 327 330-331 350 361 363 375 383 393 395 405 414 427 433 447 455 458-459 474 478 508 511}}
    {output 1080 part_regs_misses {2 19 26 35 52 62 126 171 190 193-194 211 218 227 235 244 254 259 289 318 322 339 346 353 355 372 377 382 387 417 437 439 446 450 467 483 500 503-504}}
    {output 1085 part_regs_misses {12 38 59 65 67 82 84 112 131 148 166 176 204 210 251 257 276 283 294 304 310 321 332 338 379 385 404 411 422 432 449 460 466 481 491 506-507}}
    {output 1090 part_regs_misses {4 13 39 42 68 91 117-118 132 155 181-182 196 205 231 234 260 297 309 324 333 359 362 388 438 452 461 487 490}}
    {output 1095 part_regs_misses {34 36 51 58 71 74 100 130 135 138 164 225-226 228 243 250 258 263 266 282 291-292 345 354 356 371 378 386 391 394 410 419-420 482 484 498-499}}
    {output 1100 part_regs_misses {1 44 66 83 90 97 99 114 116 147 154 163 180 236 242 275 308 315 364 370 403 425 431 436 492 495}}
    {output 1105 part_regs_misses {15 18 25 45 47 76 79 89 123 129 140 143 146 153 175 187 207 217 237 239 268 271 274 281 303 313 335 365 367 396 399 402 409 426 463 473 493}}
    {output 1110 part_regs_misses {57 77 103 106 111 121 141 162 167 170 185 249 269 290 295 298 314 397 418 423 441-443}}
    {output 1115 part_regs_misses {98 115 122 179 186 307 434-435 505}}
    {output 1120 part_regs_misses {33 50 108 161 172 178 300 306 428}}
    {output 1125 part_regs_misses {109 173 301}}
    {output 1130 part_regs_misses {429}}
    {output 995 part_regs_occupancy {38}}
    {output 1000 part_regs_occupancy {184}}
    {output 1005 part_regs_occupancy {40 136 168 185 232}}
    {output 1010 part_regs_occupancy {8 24 34 80 108 133 152 160 229}}
    {output 1015 part_regs_occupancy {37 39 67 69 72-73 130 137 150 183 198 200 211 213 226 231 233 246}}
    {output 1020 part_regs_occupancy {23 25 50 53 88 104 115 117 120 134 167 181 201 210 216-217 227 249}}
    {output 1025 part_regs_occupancy {0 5-6 16 32 64 70 89 101-102 105 121 144 165-166 172 178 182 197 230}}
    {output 1030 part_regs_occupancy {2-3 7 21-22 28 48 54 60 87 99 118 146 149 151 162 194-195 199 214-215 245 247 252}}
    {output 1035 part_regs_occupancy {18 51 66 83 114 119 128 153 204 208 224 243}}
    {output 1040 part_regs_occupancy {12 35-36 41 44 71 76 85 96 98 103 124 131 207 220 248}}
    {output 1045 part_regs_occupancy {9 82 112 140 169 176 192 225 228 240 242}}
    {output 1050 part_regs_occupancy {33 56-57 86 106 135 161 234 236}}
    {output 1055 part_regs_occupancy {19 42 55 74 100 138 147 164 179-180}}
    {output 1060 part_regs_occupancy {49 65 68 97 122 156 163 174 177 188 191 238}}
    {output 1065 part_regs_occupancy {10 15 79 92 111 142-143 159 175 223 239 250 255}}
    {output 1070 part_regs_occupancy {31 52 63 78 95 116 154 186 205 237}}
    {output 1075 part_regs_occupancy {47 58 127 129 145 193 212 254}}
    {output 1080 part_regs_occupancy {1 45 61 81 110 125 148 173 189 196 209}}
    {output 1085 part_regs_occupancy {113 141 158 170 218 235 241 251}}
    {output 1090 part_regs_occupancy {14 20 46 84 90 107 190 202 206 244 253}}
    {output 1095 part_regs_occupancy {13 17 26 43 62 109 132 222}}
    {output 1100 part_regs_occupancy {29 157}}
    {output 1105 part_regs_occupancy {4 30 77 93 126 155 171 203}}
    {output 1110 part_regs_occupancy {59 123}}
    {output 1115 part_regs_occupancy {94}}
    {output 1120 part_regs_occupancy {27 219 221}}
    {output 1125 part_regs_occupancy {11 139}}
    {output 1135 part_regs_occupancy {75 187}}
    {output 1140 part_regs_occupancy {91}}
    {output 1040 part_regs_selectors {21 61 141}}
    {output 1045 part_regs_selectors {20 140}}
    {output 1050 part_regs_selectors {93 101 113}}
    {output 1055 part_regs_selectors {2-3 23 31 43 60 63 65 83 86 100 103 123 126 143 148 151 153 155}}
    {output 1060 part_regs_selectors {5-6 13 16 25-26 33 36 45-46 53 56 62 66 73 81 85 96 105-106 116 125 133 136 142 145-146 149-150 156}}
    {output 1065 part_regs_selectors {8-9 15 35 55 68-69 71 75-76 95 108-109 111 115 121 135}}
    {output 1070 part_regs_selectors {1 30 41 70 102 110}}
    {output 1075 part_regs_selectors {0 4 7 11 40 51 67 80 104 112 120 144}}
    {output 1080 part_regs_selectors {10 18-19 29 49-50 78-79 107 118-119 122 129-131 147 158-159}}
    {output 1085 part_regs_selectors {12 28 48 64 72 74 82 88-91 128 152}}
    {output 1090 part_regs_selectors {22 42 47 84 117 127 154 157}}
    {output 1095 part_regs_selectors {17 24 39 44 59 77 92 99 139}}
    {output 1100 part_regs_selectors {14 27 38 58 87 98 114 124 132 138}}
    {output 1105 part_regs_selectors {32 37 52}}
    {output 1110 part_regs_selectors {54 57 94}}
    {output 1115 part_regs_selectors {97 134 137}}
    {output 1120 part_regs_selectors {34}}
    {input 525 pipe_part_update_p3 {48}}
    {input 535 pipe_part_update_p3 {50}}
    {input 540 pipe_part_update_p3 {47}}
    {input 550 pipe_part_update_p3 {49}}
    {input 650 pipe_part_update_p3 {36}}
    {input 705 pipe_part_update_p3 {17}}
    {input 715 pipe_part_update_p3 {16 31}}
    {input 720 pipe_part_update_p3 {23}}
    {input 735 pipe_part_update_p3 {18}}
    {input 740 pipe_part_update_p3 {19}}
    {input 745 pipe_part_update_p3 {30}}
    {input 750 pipe_part_update_p3 {29}}
    {input 770 pipe_part_update_p3 {22}}
    {input 775 pipe_part_update_p3 {25}}
    {input 780 pipe_part_update_p3 {21}}
    {input 785 pipe_part_update_p3 {20 26}}
    {input 790 pipe_part_update_p3 {28}}
    {input 795 pipe_part_update_p3 {24}}
    {input 805 pipe_part_update_p3 {27}}
    {input 845 pipe_part_update_p3 {1}}
    {input 850 pipe_part_update_p3 {0}}
    {input 855 pipe_part_update_p3 {8}}
    {input 860 pipe_part_update_p3 {10}}
    {input 865 pipe_part_update_p3 {5 7 14}}
    {input 870 pipe_part_update_p3 {9 13}}
    {input 875 pipe_part_update_p3 {2 11}}
    {input 880 pipe_part_update_p3 {12 38}}
    {input 885 pipe_part_update_p3 {3-4 15 40}}
    {input 890 pipe_part_update_p3 {6 39}}
    {input 895 pipe_part_update_p3 {37}}
    {input 900 pipe_part_update_p3 {41}}
    {input 915 pipe_part_update_p3 {51}}
    {input 920 pipe_part_update_p3 {42}}
    {input 925 pipe_part_update_p3 {44}}
    {input 935 pipe_part_update_p3 {43 45}}
    {input 950 pipe_part_update_p3 {46}}
    {input 975 pipe_part_update_p3 {33-34}}
    {input 990 pipe_part_update_p3 {32 35}}
  }
  sfl_predictor {
    {input 605 cfg_live {66}}
    {input 635 cfg_live {68}}
    {input 665 cfg_live {65}}
    {input 675 cfg_live {64}}
    {input 695 cfg_live {67 70}}
    {input 710 cfg_live {69}}
    {input 855 cfg_live {32-33 48-51 56 59}}
    {input 860 cfg_live {35 38 40-41 43 46 58}}
    {input 865 cfg_live {57}}
    {input 885 cfg_live {34 52-53 60}}
    {input 890 cfg_live {16 19 36-37 39 42 44-45 54-55 61-63}}
    {input 895 cfg_live {0-1 3 6 8-9 11 17-18 24-27 47}}
    {input 900 cfg_live {14}}
    {input 920 cfg_live {21}}
    {input 925 cfg_live {2 4-5 10 13 20 22-23 28-29}}
    {input 930 cfg_live {7 12 15 30-31}}
    {input 935 maint_pred_flush {2}}
    {input 965 maint_pred_flush {0-1}}
    {input 950 pipe_pred_lookup_p1 {4-6}}
    {input 960 pipe_pred_lookup_p1 {0-3}}
    {input 995 pipe_pred_lookup_p1 {7}}
    {input 1270 pipe_pred_lookup_p1 {8}}
    {input 1295 pipe_pred_lookup_p1 {9-10}}
    {output 925 pred_err_event {88}}
    {output 955 pred_err_event {32-39 41-42}}
    {output 960 pred_err_event {40}}
    {output 1015 pred_err_event {89}}
    {output 1020 pred_err_event {0-31 43-87}}
    {output 960 pred_init_done {}}
    {output 990 pred_maint_flush_done {}}
    {output 560 pred_pipe_row_p2 {0}}
    {output 575 pred_pipe_row_p2 {1-2}}
    {output 580 pred_pipe_row_p2 {7}}
    {output 585 pred_pipe_row_p2 {8-9}}
    {output 625 pred_pipe_row_p2 {3-6}}
    {output 635 pred_pipe_row_p2 {10-11}}
    {output 765 pred_pipe_row_p2 {12-13}}
    {output 1005 pred_sampler_train_ready {}}
    {output 1275 pred_srrip_force {}}
    {input 1370 regs_pred_force_clear {}}
    {input 1050 sampler_pred_train {18}}
    {input 1085 sampler_pred_train {7-12}}
    {input 1105 sampler_pred_train {13}}
    {input 1110 sampler_pred_train {17}}
    {input 1135 sampler_pred_train {14 16}}
    {input 1190 sampler_pred_train {0-6}}
    {input 1195 sampler_pred_train {15}}
  }
  sfl_regs {
    {input 885 err_regs_status {113-114}}
    {input 895 err_regs_status {4}}
    {input 900 err_regs_status {13}}
    {input 905 err_regs_status {116}}
    {input 910 err_regs_status {20 64 115}}
    {input 920 err_regs_status {55 129}}
    {input 925 err_regs_status {67 107}}
    {input 930 err_regs_status {31 36 89 122}}
    {input 935 err_regs_status {29 47}}
    {input 940 err_regs_status {28 50 60 66 69 77 97 103 127}}
    {input 945 err_regs_status {14 18 25 48 57 61 73 75 128}}
    {input 950 err_regs_status {9 12 26 44 52 56 63 70-71 80-82 95 98 119}}
    {input 955 err_regs_status {16 32 90}}
    {input 960 err_regs_status {11 22 27 34 85-87}}
    {input 965 err_regs_status {54 84 120 131}}
    {input 970 err_regs_status {1 15 35 37-38 42-43 59 72 74 76 94 104-106 110 121 125 130}}
    {input 975 err_regs_status {0 2 8 17 39 46 91-92 99 101 109 124}}
    {input 980 err_regs_status {6-7 10 19 23 30 51 53 62 78-79 93 96 111-112 126}}
    {input 985 err_regs_status {3 45 68 83}}
    {input 990 err_regs_status {24 49 88 117-118}}
    {input 995 err_regs_status {102}}
    {input 1000 err_regs_status {33 58 65 123}}
    {input 1005 err_regs_status {5 21 40 100 108}}
    {input 1010 err_regs_status {41}}
    {input 95 maint_status {39}}
    {input 895 maint_status {6-8 19}}
    {input 900 maint_status {9-12 14-16}}
    {input 905 maint_status {13 17}}
    {input 910 maint_status {32-33}}
    {input 915 maint_status {26 29}}
    {input 920 maint_status {3-5 18 28 35}}
    {input 925 maint_status {2 20 22-23 25 27 30}}
    {input 930 maint_status {24 31}}
    {input 940 maint_status {1 21 37}}
    {input 945 maint_status {0}}
    {input 960 maint_status {34}}
    {input 975 maint_status {36}}
    {input 980 maint_status {38}}
    {input 1000 maint_status {40}}
    {input 850 part_regs_misses {429}}
    {input 855 part_regs_misses {109 173 301}}
    {input 860 part_regs_misses {33 50 108 161 172 178 300 306}}
    {input 865 part_regs_misses {115 179 307 428 434-435 505}}
    {input 870 part_regs_misses {77 98 103 106 121-122 141 162 167 170 186 269 290 295 314 418 423 442-443}}
    {input 875 part_regs_misses {15 18 25 45 47 57 76 79 89 111 129 140 143 146 153 175 185 207 217 237 239 249 268 271 274 281 298 303 313 335 365 367 396-397 402 409 441 463 473 493}}
    {input 880 part_regs_misses {1 44 83 97 99 114 116 123 147 163 180 187 236 242 275 308 315 364 370 399 403 425-426 436 492}}
    {input 885 part_regs_misses {34 36 51 58 66 71 74 90 130 135 138 154 225-226 243 250 258 263 282 291-292 345 354 371 386 391 410 419-420 431 484 495 498-499}}
    {input 890 part_regs_misses {4 13 39 42 68 100 117 132 164 181 196 205 228 231 234 260 266 297 309 324 333 356 359 362 378 388 394 438 452 461 482 487 490}}
    {input 895 part_regs_misses {12 38 59 65 67 82 84 91 112 118 131 148 155 166 176 182 204 210 251 257 276 283 294 304 310 321 332 338 385 404 411 422 432 449 460 466 481 491 506-507}}
    {input 900 part_regs_misses {2 19 26 35 52 62 126 171 193-194 211 218 227 235 244 254 259 289 339 353 355 372 377 379 382 387 417 437 439 467 500 504}}
    {input 905 part_regs_misses {7 10-11 30 43 63 85 94 107 119 127 139 149 158 183-184 190-191 199 202-203 222 247-248 255 265 277 286 299 318-319 322 327 330 346 350 363 383 393 395 405 414 427 433 446 450 455 458-459 474 478 483 503 508 511}}
    {input 910 part_regs_misses {6 23-24 27 31 40 53-56 75 80 86-88 95 104 120 134 144 150-152 159 168 215-216 219 223 232 245-246 262 267 272 278-279 287 311-312 331 343-344 351 361 373 375-376 390 400 406-408 415 440 444 447 471-472 479 489 496 510}}
    {input 915 part_regs_misses {3 5 8 17 20 28 37 48-49 60 69 72 81 92 101-102 113 124 133 136 145 156 165 174 177 188 195 197 200 209 212 220 229-230 238 240-241 252 261 264 280 284 293 296 305 316 323 325 328 340 347-348 357-358 360 368-369 374 380 392 421 424 430 451 453 456 465 468 475-476 485-486 494 497 502}}
    {input 920 part_regs_misses {14 32 46 78 96 110 142 160 206 270 273 302 334 337 366 389 398 401 412 462 480 488 501}}
    {input 925 part_regs_misses {0 21-22 61 64 93 125 128 157 189 192 213-214 221 224 253 256 288 317 320 329 341 352 381 384 416 448 457 469}}
    {input 930 part_regs_misses {16 29 70 198 208 285 326 336 342 349 413 445 454 464 470 477 509}}
    {input 935 part_regs_misses {41 105 137 169 201 233}}
    {input 940 part_regs_misses {9 73}}
    {input 840 part_regs_occupancy {91}}
    {input 845 part_regs_occupancy {75 187}}
    {input 855 part_regs_occupancy {11 139}}
    {input 860 part_regs_occupancy {221}}
    {input 865 part_regs_occupancy {27 94 219}}
    {input 870 part_regs_occupancy {123}}
    {input 875 part_regs_occupancy {4 30 59 77 126 155 171 203}}
    {input 880 part_regs_occupancy {93 157}}
    {input 885 part_regs_occupancy {26 29 62 109 132 222}}
    {input 890 part_regs_occupancy {13-14 17 20 43 46 90 202 244 253}}
    {input 895 part_regs_occupancy {84 107 141 158 170 190 206 218 235 241 251}}
    {input 900 part_regs_occupancy {45 61 81 110 113 125 148 173 189 196 209}}
    {input 905 part_regs_occupancy {1 47 58 127 129 193 212 254}}
    {input 910 part_regs_occupancy {31 52 63 95 116 145 154 205 237}}
    {input 915 part_regs_occupancy {10 15 78-79 92 111 142-143 159 175 186 223 250 255}}
    {input 920 part_regs_occupancy {49 65 68 97 122 156 163 174 177 188 191 238-239}}
    {input 925 part_regs_occupancy {19 74 100 138 164 179-180}}
    {input 930 part_regs_occupancy {33 42 55-57 86 106 135 147 161 234 236}}
    {input 935 part_regs_occupancy {9 140 169 176 192 225 228 240 242}}
    {input 940 part_regs_occupancy {12 35-36 41 76 82 85 98 103 112 124 131 207 220 248}}
    {input 945 part_regs_occupancy {18 44 51 71 96 114 119 128 153 204 208 243}}
    {input 950 part_regs_occupancy {2-3 7 21 28 54 60 66 83 87 99 118 146 151 194 199 215 224 245 247 252}}
    {input 955 part_regs_occupancy {0 5-6 16 22 32 48 64 70 89 101-102 105 144 149 162 166 178 182 195 197 214 230}}
    {input 960 part_regs_occupancy {23 25 50 53 88 104 115 117 120-121 134 165 167 172 210 216 227 249}}
    {input 965 part_regs_occupancy {37 39 67 69 72-73 130 137 150 181 183 198 200-201 211 213 217 226 233 246}}
    {input 970 part_regs_occupancy {24 34 80 108 133 152 160 229 231}}
    {input 975 part_regs_occupancy {8 40 168 185 232}}
    {input 980 part_regs_occupancy {136 184}}
    {input 985 part_regs_occupancy {38}}
    {input 860 part_regs_selectors {34}}
    {input 865 part_regs_selectors {134}}
    {input 870 part_regs_selectors {54 57 94 97 137}}
    {input 875 part_regs_selectors {37 52}}
    {input 880 part_regs_selectors {14 27 32 38 98 114 124 132}}
    {input 885 part_regs_selectors {17 24 39 44 58-59 77 87 92 99 138-139}}
    {input 890 part_regs_selectors {22 42 47 84 127 154}}
    {input 895 part_regs_selectors {12 64 72 74 82 89-91 117 152 157}}
    {input 900 part_regs_selectors {18 28-29 48-50 78 88 107 118-119 122 128-131 147 158-159}}
    {input 905 part_regs_selectors {4 7 10-11 19 40 51 79 104 112 120 144}}
    {input 910 part_regs_selectors {0 30 41 67 70 80 110}}
    {input 915 part_regs_selectors {1 8 15 35 55 68 71 75-76 95 102 108-109 115 121 135}}
    {input 920 part_regs_selectors {5-6 9 13 16 25-26 33 36 45-46 53 56 62 69 73 85 96 105-106 111 116 125 133 136 142 145-146 149-150 156}}
    {input 925 part_regs_selectors {2-3 23 31 43 60 63 65-66 81 83 86 100 126 143 151 153 155}}
    {input 930 part_regs_selectors {101 103 113 123 148}}
    {input 935 part_regs_selectors {20 93 140}}
    {input 940 part_regs_selectors {21 61 141}}
    {input 975 pipe_regs_commit_ack {}}
    {input 705 pred_srrip_force {}}
    {output 1040 regs_cfg {0}}
    {output 1055 regs_cfg {519}}
    {output 1060 regs_cfg {471}}
    {output 1070 regs_cfg {503}}
    {output 1075 regs_cfg {342 552 554 557 563 664 666 669 675 680 682 685 691 712 714 717 723}}
    {output 1080 regs_cfg {359 553 568 570 573 579 584 586 589 595 600 602 605 611 648 650 653 659 665 667-668 672 674 677-679 681 696 698 701 707 713 728 730 733 739}}
    {output 1085 regs_cfg {311 391 455 564 569 585 596 601 616 618 621 627 649 651-652 656 658 661-663 692 697 724 729}}
    {output 1090 regs_cfg {518 580 612 617 619-620 624 626 629-634 637 643 708 740 749 755}}
    {output 1095 regs_cfg {453 555-556 560 562 565-567 587-588 592 594 597-599 635-636 640 642 645-647 676 683-684 688 690 693-695 715-716 720 722 725-727 744-748 752 754 757-760 762-765 768 770-771 773-781 784 786-787 789-792 794-797 800 802-803 805-807}}
    {output 1100 regs_cfg {135 343 452 571-572 576 578 581-583 603-604 608 610 613-615 660 670-671 673 686 689 699-700 704 706 709-711 731-732 736 738 741-743 761 793}}
    {output 1105 regs_cfg {310 502 558-559 561 574 577 590-591 593 606 609 628 654-655 657 687 702 705 718-719 721 734 737}}
    {output 1110 regs_cfg {247 357 575 607 622-623 625 644 703 735 756 788}}
    {output 1115 regs_cfg {327 341 358 454 638-639 641 750 753 772 804}}
    {output 1120 regs_cfg {183 215 486 751 766-767 769 782-783 785 798-799 801}}
    {output 1125 regs_cfg {167 340 470}}
    {output 1130 regs_cfg {103 119 390 421 439 501}}
    {output 1135 regs_cfg {309 436-437 469 487 500}}
    {output 1140 regs_cfg {246 371 375 438 485 517}}
    {output 1145 regs_cfg {55 71 308 420 423 551}}
    {output 1150 regs_cfg {149 262 279 422 468 515}}
    {output 1155 regs_cfg {199 214 231 324 326}}
    {output 1160 regs_cfg {134 151 198 245 325 356 372 388 466-467 495 535}}
    {output 1165 regs_cfg {9 13 17 21 25 29 33 37 51 166 182 389 404 419 516}}
    {output 1170 regs_cfg {11 15 19 23 27 31 35 39 118 133 165 197 263 373 550}}
    {output 1175 regs_cfg {53-54 179 193 211-213 295 307 374 407 549}}
    {output 1180 regs_cfg {49 132 148 150 180-181 210 230 306 370 387 405 443 492}}
    {output 1185 regs_cfg {46-47 87 117 195-196 278 300 386 401 406 418 429 534 544-545}}
    {output 1190 regs_cfg {8 12 16 20 24 28 32 36 116 178 261 277 294 385 448-451 465 497-499 531}}
    {output 1195 regs_cfg {10 14 18 22 26 30 34 38 85 164 243-244 303-305 317 355 426 463-464 514}}
    {output 1200 regs_cfg {52 102 227 229 260 301-302 319 347 352 435 442 444 459 496 513 533}}
    {output 1205 regs_cfg {45 50 86 126 163 226 353-354 368-369 400 413 424-425 430-431 434 461}}
    {output 1210 regs_cfg {70 84 209 259 276 336 379 395 403 417 428 433 462}}
    {output 1215 regs_cfg {48 194 207 219 257-258 337-339 350-351 414-415 484 508 526 529 532 547-548}}
    {output 1220 regs_cfg {127 161 176-177 205 225 316 348 380-381 441 494 543 546}}
    {output 1225 regs_cfg {42 44 62 162 173 206 228 256 269-270 293 298 318 330 346 366-367 447 458 488-490 493 512 528 530}}
    {output 1230 regs_cfg {43 61 69 142 160 175 203 266 268 273-274 297 320 323 331 365 384 402 409 412 416 427 432 456 481-482 525 539}}
    {output 1235 regs_cfg {64 66 100-101 130-131 143 157 174 204 224 289 296 321 382-383 408 445 457 460 506 511 527}}
    {output 1240 regs_cfg {63 98-99 109 113 115 128 158-159 189 200-201 208 264-265 275 290 335 360 378 410 440 446 476}}
    {output 1245 regs_cfg {111-112 144-146 170 218 223 292 329 344-345 349 361-362 394 397-399 483 541-542}}
    {output 1250 regs_cfg {7 41 77 125 138 141 169 192 217 220-222 242 254 299 322 377 392 491 507 509-510 520-521 524 538}}
    {output 1255 regs_cfg {65 67-68 83 108 122-123 139 171 187 191 235 238-239 283 291 363 376 393}}
    {output 1260 regs_cfg {58 78 82 96-97 110 129 172 184 188 202 240 284 286-288 315 333-334 474-475 478 505 537}}
    {output 1265 regs_cfg {59-60 95 114 137 140 186 267 314 411 479 522-523 536}}
    {output 1270 regs_cfg {6 57 79 106 124 136 147 154 190 232-234 236-237 252-253 255 285 328 332 396 480}}
    {output 1275 regs_cfg {81 153 168 216 250 272 364}}
    {output 1280 regs_cfg {40 80 91-92 94 241 251 271 282 313 472-473}}
    {output 1285 regs_cfg {477 504 540}}
    {output 1290 regs_cfg {90 120-121 155-156 185 249 281}}
    {output 1295 regs_cfg {73 75 88-89 93 107 248}}
    {output 1300 regs_cfg {5 56}}
    {output 1305 regs_cfg {152 312}}
    {output 1315 regs_cfg {74 105 280}}
    {output 1320 regs_cfg {72 104}}
    {output 1325 regs_cfg {76}}
    {output 1335 regs_cfg {4}}
    {output 1375 regs_cfg {3}}
    {output 1750 regs_cfg {1-2}}
    {output 1050 regs_cfg_live {7 15}}
    {output 1055 regs_cfg_live {4-5 10 12-13 22-23 28 30-31}}
    {output 1060 regs_cfg_live {2 20-21 29}}
    {output 1080 regs_cfg_live {14}}
    {output 1085 regs_cfg_live {0-1 3 6 8-9 11 18 25-27 47}}
    {output 1090 regs_cfg_live {16-17 19 24 36 39 44-45 54 62-63}}
    {output 1095 regs_cfg_live {34 37 42 52-53 55 60-61}}
    {output 1120 regs_cfg_live {38 40-41 43 46 57-58}}
    {output 1125 regs_cfg_live {32-33 35 48-51 56 59}}
    {output 1270 regs_cfg_live {69}}
    {output 1285 regs_cfg_live {67}}
    {output 1290 regs_cfg_live {70}}
    {output 1305 regs_cfg_live {64}}
    {output 1320 regs_cfg_live {65}}
    {output 1350 regs_cfg_live {68}}
    {output 1375 regs_cfg_live {66}}
    {output 775 regs_err_ctrl {20}}
    {output 795 regs_err_ctrl {21}}
    {output 800 regs_err_ctrl {16}}
    {output 810 regs_err_ctrl {23-24 26-28}}
    {output 815 regs_err_ctrl {25}}
    {output 820 regs_err_ctrl {22 29}}
    {output 840 regs_err_ctrl {18}}
    {output 870 regs_err_ctrl {30}}
    {output 880 regs_err_ctrl {19}}
    {output 990 regs_err_ctrl {0 14}}
    {output 1010 regs_err_ctrl {15}}
    {output 1105 regs_err_ctrl {3}}
    {output 1150 regs_err_ctrl {1 4 9-11}}
    {output 1160 regs_err_ctrl {6-7 12}}
    {output 1170 regs_err_ctrl {5 8}}
    {output 1190 regs_err_ctrl {2 13}}
    {output 1205 regs_err_ctrl {17}}
    {output 600 regs_maint_cmd {1}}
    {output 615 regs_maint_cmd {3}}
    {output 625 regs_maint_cmd {0}}
    {output 645 regs_maint_cmd {2}}
    {output 780 regs_maint_cmd {64}}
    {output 905 regs_maint_cmd {62}}
    {output 915 regs_maint_cmd {63}}
    {output 920 regs_maint_cmd {60-61}}
    {output 955 regs_maint_cmd {22 43 58-59}}
    {output 960 regs_maint_cmd {18-21 23-42 44-57}}
    {output 965 regs_maint_cmd {4-5}}
    {output 975 regs_maint_cmd {10 13-15 17}}
    {output 980 regs_maint_cmd {11-12}}
    {output 985 regs_maint_cmd {16}}
    {output 1170 regs_maint_cmd {9}}
    {output 1175 regs_maint_cmd {8}}
    {output 1180 regs_maint_cmd {6-7}}
    {output 1520 regs_pipe_commit_req {}}
    {output 610 regs_pred_force_clear {}}
    {input 940 sampler_regs_drops {4}}
    {input 945 sampler_regs_drops {15}}
    {input 950 sampler_regs_drops {18 25}}
    {input 955 sampler_regs_drops {9 13 27}}
    {input 960 sampler_regs_drops {1}}
    {input 965 sampler_regs_drops {3 19 24}}
    {input 970 sampler_regs_drops {11 29}}
    {input 980 sampler_regs_drops {26}}
    {input 985 sampler_regs_drops {5 7 10}}
    {input 990 sampler_regs_drops {2 14 23}}
    {input 995 sampler_regs_drops {8 21 28 30}}
    {input 1000 sampler_regs_drops {16-17}}
    {input 1005 sampler_regs_drops {6 12 20 22}}
    {input 1010 sampler_regs_drops {0 31}}
  }
  sfl_sampler {
    {input 705 maint_sampler_rotate {}}
    {input 850 pipe_sampler_access_p3 {52}}
    {input 875 pipe_sampler_access_p3 {46 51}}
    {input 880 pipe_sampler_access_p3 {45}}
    {input 990 pipe_sampler_access_p3 {23-34}}
    {input 995 pipe_sampler_access_p3 {11-22}}
    {input 1015 pipe_sampler_access_p3 {4-6 9-10}}
    {input 1025 pipe_sampler_access_p3 {0-3 7}}
    {input 1045 pipe_sampler_access_p3 {8}}
    {input 1060 pipe_sampler_access_p3 {35-44}}
    {input 1075 pipe_sampler_access_p3 {47 50}}
    {input 1080 pipe_sampler_access_p3 {48-49}}
    {input 1640 pipe_sampler_access_p3 {53}}
    {input 975 pred_sampler_train_ready {}}
    {output 965 sampler_init_done {}}
    {output 785 sampler_pred_train {15}}
    {output 790 sampler_pred_train {0-6}}
    {output 845 sampler_pred_train {14 16}}
    {output 875 sampler_pred_train {13 17}}
    {output 900 sampler_pred_train {7-12}}
    {output 930 sampler_pred_train {18}}
    {output 970 sampler_regs_drops {31}}
    {output 975 sampler_regs_drops {0 6 20 22}}
    {output 980 sampler_regs_drops {12 16-17}}
    {output 985 sampler_regs_drops {21 28}}
    {output 990 sampler_regs_drops {2 8 14 23 30}}
    {output 995 sampler_regs_drops {5 7 10}}
    {output 1000 sampler_regs_drops {26}}
    {output 1010 sampler_regs_drops {11 29}}
    {output 1015 sampler_regs_drops {3 19 24}}
    {output 1020 sampler_regs_drops {1}}
    {output 1025 sampler_regs_drops {9 13 27}}
    {output 1030 sampler_regs_drops {18 25}}
    {output 1035 sampler_regs_drops {15}}
    {output 1040 sampler_regs_drops {4}}
  }
  sfl_stash_rsp {
    {input 230 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4}}
    {input 655 cfg {76}}
    {input 665 cfg {72 74 104-105 280}}
    {input 675 cfg {312}}
    {input 680 cfg {5 56 152}}
    {input 685 cfg {73 75 88-89 93 248}}
    {input 690 cfg {90 107 120-121 155-156 249 281}}
    {input 695 cfg {185 477 504 540}}
    {input 700 cfg {40 80 91-92 241 282 313 472}}
    {input 705 cfg {81 94 153 216 250-251 271-272 473}}
    {input 710 cfg {6 79 106 124 136 154 168 190 232-234 252-253 255 285 328 364 396 480}}
    {input 715 cfg {57 59-60 114 137 140 147 186 236-237 267 314 332 479 522-523}}
    {input 720 cfg {58 78 82 95-97 129 172 184 188 202 284 286 288 334 411 474-475 505 536-537}}
    {input 725 cfg {65 68 108 110 122-123 139 187 239-240 283 287 291 315 333 376 393 478}}
    {input 730 cfg {7 41 67 77 83 125 138 169 171 191-192 217 220-222 235 238 242 254 299 363 377 392 491 507 509-510 520-521 524 538}}
    {input 735 cfg {112 141 144-146 223 292 322 329 344-345 349 361-362 394 397-398 483 541}}
    {input 740 cfg {63 98-99 109 111 113 158-159 170 189 200-201 208 218 264 335 360 378 399 440 446 542}}
    {input 745 cfg {64 66 100 115 128 130-131 157 224 265 275 289-290 296 382-383 408 410 460 476 506}}
    {input 750 cfg {43 61 69 101 143 174-175 203-204 266 268 273-274 297 320-321 323 331 384 409 412 416 427 432 445 456-457 481 511 525 527 539}}
    {input 755 cfg {42 44 62 142 160 162 173 206 228 256 269-270 293 298 318 330 346 365-367 402 458 482 488-489 493 512 530}}
    {input 760 cfg {161 176 205 225 348 380-381 441 447 490 494 528 543 546}}
    {input 765 cfg {127 177 194 207 219 258 316 337-339 350-351 414-415 484 508 526 529 532 547-548}}
    {input 770 cfg {48 70 84 209 257 259 276 336 379 395 403 417 428 433 462}}
    {input 775 cfg {45 50 126 163 226 353-354 368-369 400 413 424-425 430-431 434 461}}
    {input 780 cfg {52 86 102 229 260 301-302 319 347 352 435 442 444 459 513 533}}
    {input 785 cfg {10 14 18 22 26 30 38 85 164 227 243-244 303-305 317 355 463-464 496 514}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 116 178 261 277 294 385 426 465 497-499 531}}
    {input 795 cfg {46 87 117 195-196 300 386 401 406 429 448-451 534 544}}
    {input 800 cfg {47 49 132 148 150 180-181 230 278 306 387 405 418 443 492 545}}
    {input 805 cfg {54 179 193 210-213 295 307 370 407 549}}
    {input 810 cfg {11 15 19 23 27 31 35 39 53 118 133 165 197 263 373-374 550}}
    {input 815 cfg {9 13 17 21 25 29 33 37 51 182 404 419}}
    {input 820 cfg {134 166 198 245 325 388-389 466-467 516 535}}
    {input 825 cfg {151 199 214 231 324 326 356 372 495}}
    {input 830 cfg {149 262 279 422 515}}
    {input 835 cfg {55 71 420 423 468 551}}
    {input 840 cfg {246 308 375 438 485 517}}
    {input 845 cfg {371 436-437 469 487}}
    {input 850 cfg {103 309 390 421 439 500-501}}
    {input 855 cfg {119 167 470}}
    {input 860 cfg {340 486 766-767 769 798-799 801}}
    {input 865 cfg {183 215 327 341 358 454 638-639 641 750-751 753 772 782-783 785 804}}
    {input 870 cfg {247 357 622-623 625 644 756 788}}
    {input 875 cfg {310 502 559 574-575 577 591 606-607 609 628 654-655 657 702-703 705 719 734-735 737}}
    {input 880 cfg {135 343 452 558 561 582 590 593 603-604 608 610 613-615 660 670-671 673 686-687 689 718 721 761 793}}
    {input 885 cfg {453 555-556 560 562 565-567 571-572 576 578 581 583 587-588 592 594 597-599 635-636 640 642 645-647 676 683-684 688 690 693-695 699-700 704 706 709-711 715-716 720 722 725-727 731-732 736 738 741-743 745 760 762-765 768 770-771 773-775 777 792 794-797 800 802-803 805-807}}
    {input 890 cfg {518 580 612 619-620 624 626 629-634 637 643 708 740 744 746-749 752 754-755 757-759 776 778-781 784 786-787 789-791}}
    {input 895 cfg {311 391 455 564 569 596 601 616-618 621 627 651-652 656 658 661-663 692 697 724 729}}
    {input 900 cfg {359 553 568 570 573 579 585 600 602 605 611 648-650 653 659 667-668 672 674 677-679 681 696 698 701 707 713 728 730 733 739}}
    {input 905 cfg {342 552 554 557 563 584 586 589 595 664-666 669 675 680 682 685 691 712 714 717 723}}
    {input 915 cfg {503}}
    {input 920 cfg {471}}
    {input 925 cfg {519}}
    {input 940 cfg {0}}
    {input 1030 data_rsp_push_p5 {520-532}}
    {input 1090 data_rsp_push_p5 {533}}
    {input 1495 data_rsp_push_p5 {5}}
    {input 1500 data_rsp_push_p5 {6-7 372 377}}
    {input 1505 data_rsp_push_p5 {392 449}}
    {input 1510 data_rsp_push_p5 {144 274 315 320 338 353 368 373 384 399 420 433 452}}
    {input 1515 data_rsp_push_p5 {0 306 335 436 451 454}}
    {input 1520 data_rsp_push_p5 {289 304 314 328 330 334 361 396 418 423 434 439}}
    {input 1525 data_rsp_push_p5 {4 137-138 146 206-207 270-271 273 329 332-333 336-337 363 365 367 374 381 393 400 453}}
    {input 1530 data_rsp_push_p5 {136 205 209 259 305 380 397-398 401-402 424 438}}
    {input 1535 data_rsp_push_p5 {8 142 200 258 264-266 268-269 272 275 308-309 311 362 366 371 375 378-379 382-383 394-395 403 406 408 412 425-426 428 440-442 445 448}}
    {input 1540 data_rsp_push_p5 {65 67-68 122 140-141 143 145 154 162 204 208 210 214 245 260 276 290-291 307 310 313 316-319 340 370 390 407 409-411 413 421-422 427 431 437 443-444 516}}
    {input 1545 data_rsp_push_p5 {51 55 118 128 201 222-225 237-240 253-255 262 322 339 344 354-355 359 385-386 404-405 414-417 419 429-430 432 435 446-447 455 467 482 498 515}}
    {input 1550 data_rsp_push_p5 {9-10 13 17-18 78 81 97 112 114-115 139 171 267 331 376 450 479 494 510 513-514 519}}
    {input 1555 data_rsp_push_p5 {2 12 14-16 50 52-54 66 69-70 72-74 76-77 79-80 155-156 170 186-187 202 220 233 257 261 277 281 285 288 292-293 297 299 312 321 341-343 346 349-351 358 364 389 391 464 471-472 475 480 491 517}}
    {input 1560 data_rsp_push_p5 {1 49 117 124 159 167 175-176 235 251 278-280 282-284 286-287 294-295 298 300-303 325-326 345 347-348 352 360 369 457 476 486-487 490 495 502-503 506-507 511 518}}
    {input 1565 data_rsp_push_p5 {56 71 82 113 116 119 121 123 125-127 149-152 158 161 164 166 174 178 180-184 188 190-192 195 197-199 213 218-219 227-228 243 248-249 296 323-324 458 460-461 465}}
    {input 1570 data_rsp_push_p5 {28 44 83 130 147-148 153 157 160 163 165 168-169 172-173 177 179 185 189 193-194 196 203 217 232 234 250 263 327 485 497 501}}
    {input 1575 data_rsp_push_p5 {60 230-231 456 469-470 474 484 489 500 505}}
    {input 1580 data_rsp_push_p5 {11 25 29 40 43 59 84 87-88 98-99 108-110 129 211 215 226 229 241-242 246 387-388 463 488 492-493 496}}
    {input 1585 data_rsp_push_p5 {85 92 101 111 131 134 256 356-357 473 477-478 504 508-509 512}}
    {input 1590 data_rsp_push_p5 {3 19 21 34-36 38 64 86 90-91 93-96 100 102-103 132-133 459 462 466 468 481 483 499}}
    {input 1595 data_rsp_push_p5 {20 22-24 26-27 30-31 33 37 39 41 45-46 48 57-58 61 75 89 104-107 120 135 212 216 221 236 244 247 252}}
    {input 1600 data_rsp_push_p5 {42 62-63}}
    {input 1610 data_rsp_push_p5 {32 47}}
    {input 875 data_rsp_push_valid_p5 {}}
    {input 955 mshr_rsp_fill_push {533}}
    {input 1015 mshr_rsp_fill_push {0-532}}
    {input 845 mshr_rsp_fill_push_valid {}}
    {input 620 pipe_rsp_opcode_p1 {0-1}}
    {input 630 pipe_rsp_opcode_p1 {2}}
    {input 670 pipe_rsp_partition_p1 {0}}
    {input 705 pipe_rsp_partition_p1 {1}}
    {input 735 pipe_rsp_partition_p1 {2}}
    {input 755 pipe_rsp_partition_p1 {3}}
    {input 1325 pipe_rsp_slot_release_p3 {}}
    {input 1230 pipe_rsp_slot_reserve_p0 {}}
    {output 940 rsp_err_event {87-88}}
    {output 960 rsp_err_event {85}}
    {output 1020 rsp_err_event {0-84 86}}
    {output 1045 rsp_err_event {89}}
    {output 500 rsp_hit_slot_freed {}}
    {output 925 rsp_mshr_fill_freed {}}
    {output 1020 rsp_pipe_partition_p1 {3}}
    {output 1040 rsp_pipe_partition_p1 {2}}
    {output 1070 rsp_pipe_partition_p1 {1}}
    {output 1110 rsp_pipe_partition_p1 {0}}
    {output 1425 rsp_pipe_slot_available {}}
  }
  sfl_tag_pipe {
    {input 230 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4}}
    {input 655 cfg {76}}
    {input 665 cfg {72 74 104-105 280}}
    {input 675 cfg {312}}
    {input 680 cfg {5 56 152}}
    {input 685 cfg {73 75 88-89 93 248}}
    {input 690 cfg {90 107 120-121 155-156 249 281}}
    {input 695 cfg {185 477 504 540}}
    {input 700 cfg {40 80 91-92 241 282 313 472}}
    {input 705 cfg {81 94 153 216 250-251 271-272 473}}
    {input 710 cfg {6 79 106 124 136 154 168 190 232-234 252-253 255 285 328 364 396 480}}
    {input 715 cfg {57 59-60 114 137 140 147 186 236-237 267 314 332 479 522-523}}
    {input 720 cfg {58 78 82 95-97 129 172 184 188 202 284 286 288 334 411 474-475 505 536-537}}
    {input 725 cfg {65 68 108 110 122-123 139 187 239-240 283 287 291 315 333 376 393 478}}
    {input 730 cfg {7 41 67 77 83 125 138 169 171 191-192 217 220-222 235 238 242 254 299 363 377 392 491 507 509-510 520-521 524 538}}
    {input 735 cfg {112 141 144-146 223 292 322 329 344-345 349 361-362 394 397-398 483 541}}
    {input 740 cfg {63 98-99 109 111 113 158-159 170 189 200-201 208 218 264 335 360 378 399 440 446 542}}
    {input 745 cfg {64 66 100 115 128 130-131 157 224 265 275 289-290 296 382-383 408 410 460 476 506}}
    {input 750 cfg {43 61 69 101 143 174-175 203-204 266 268 273-274 297 320-321 323 331 384 409 412 416 427 432 445 456-457 481 511 525 527 539}}
    {input 755 cfg {42 44 62 142 160 162 173 206 228 256 269-270 293 298 318 330 346 365-367 402 458 482 488-489 493 512 530}}
    {input 760 cfg {161 176 205 225 348 380-381 441 447 490 494 528 543 546}}
    {input 765 cfg {127 177 194 207 219 258 316 337-339 350-351 414-415 484 508 526 529 532 547-548}}
    {input 770 cfg {48 70 84 209 257 259 276 336 379 395 403 417 428 433 462}}
    {input 775 cfg {45 50 126 163 226 353-354 368-369 400 413 424-425 430-431 434 461}}
    {input 780 cfg {52 86 102 229 260 301-302 319 347 352 435 442 444 459 513 533}}
    {input 785 cfg {10 14 18 22 26 30 38 85 164 227 243-244 303-305 317 355 463-464 496 514}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 116 178 261 277 294 385 426 465 497-499 531}}
    {input 795 cfg {46 87 117 195-196 300 386 401 406 429 448-451 534 544}}
    {input 800 cfg {47 49 132 148 150 180-181 230 278 306 387 405 418 443 492 545}}
    {input 805 cfg {54 179 193 210-213 295 307 370 407 549}}
    {input 810 cfg {11 15 19 23 27 31 35 39 53 118 133 165 197 263 373-374 550}}
    {input 815 cfg {9 13 17 21 25 29 33 37 51 182 404 419}}
    {input 820 cfg {134 166 198 245 325 388-389 466-467 516 535}}
    {input 825 cfg {151 199 214 231 324 326 356 372 495}}
    {input 830 cfg {149 262 279 422 515}}
    {input 835 cfg {55 71 420 423 468 551}}
    {input 840 cfg {246 308 375 438 485 517}}
    {input 845 cfg {371 436-437 469 487}}
    {input 850 cfg {103 309 390 421 439 500-501}}
    {input 855 cfg {119 167 470}}
    {input 860 cfg {340 486 766-767 769 798-799 801}}
    {input 865 cfg {183 215 327 341 358 454 638-639 641 750-751 753 772 782-783 785 804}}
    {input 870 cfg {247 357 622-623 625 644 756 788}}
    {input 875 cfg {310 502 559 574-575 577 591 606-607 609 628 654-655 657 702-703 705 719 734-735 737}}
    {input 880 cfg {135 343 452 558 561 582 590 593 603-604 608 610 613-615 660 670-671 673 686-687 689 718 721 761 793}}
    {input 885 cfg {453 555-556 560 562 565-567 571-572 576 578 581 583 587-588 592 594 597-599 635-636 640 642 645-647 676 683-684 688 690 693-695 699-700 704 706 709-711 715-716 720 722 725-727 731-732 736 738 741-743 745 760 762-765 768 770-771 773-775 777 792 794-797 800 802-803 805-807}}
    {input 890 cfg {518 580 612 619-620 624 626 629-634 637 643 708 740 744 746-749 752 754-755 757-759 776 778-781 784 786-787 789-791}}
    {input 895 cfg {311 391 455 564 569 596 601 616-618 621 627 651-652 656 658 661-663 692 697 724 729}}
    {input 900 cfg {359 553 568 570 573 579 585 600 602 605 611 648-650 653 659 667-668 672 674 677-679 681 696 698 701 707 713 728 730 733 739}}
    {input 905 cfg {342 552 554 557 563 584 586 589 595 664-666 669 675 680 682 685 691 712 714 717 723}}
    {input 915 cfg {503}}
    {input 920 cfg {471}}
    {input 925 cfg {519}}
    {input 940 cfg {0}}
    {input 205 data_pipe_stall_req {}}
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
    {input 1185 ingress_pipe_op_p0 {136}}
    {input 1190 ingress_pipe_op_p0 {137}}
    {input 1195 ingress_pipe_op_p0 {138}}
    {input 1205 ingress_pipe_op_p0 {110-135}}
    {input 1220 ingress_pipe_op_p0 {69-71 78-81}}
    {input 1230 ingress_pipe_op_p0 {59-63 65-68 72-77 82-93}}
    {input 1265 ingress_pipe_op_p0 {64}}
    {input 85 ingress_pipe_stall_req {}}
    {input 95 maint_status {39}}
    {input 895 maint_status {6-8 19}}
    {input 900 maint_status {9-12 14-16}}
    {input 905 maint_status {13 17}}
    {input 910 maint_status {32-33}}
    {input 915 maint_status {26 29}}
    {input 920 maint_status {3-5 18 28 35}}
    {input 925 maint_status {2 20 22-23 25 27 30}}
    {input 930 maint_status {24 31}}
    {input 940 maint_status {1 21 37}}
    {input 945 maint_status {0}}
    {input 960 maint_status {34}}
    {input 975 maint_status {36}}
    {input 980 maint_status {38}}
    {input 1000 maint_status {40}}
    {input 30 mshr_pipe_free_count {6}}
    {input 40 mshr_pipe_free_count {4}}
    {input 45 mshr_pipe_free_count {1 3}}
    {input 70 mshr_pipe_free_count {2 5}}
    {input 90 mshr_pipe_free_count {0}}
    {input 870 mshr_pipe_free_index {4}}
    {input 875 mshr_pipe_free_index {5}}
    {input 905 mshr_pipe_free_index {3}}
    {input 935 mshr_pipe_free_index {0}}
    {input 955 mshr_pipe_free_index {2}}
    {input 965 mshr_pipe_free_index {1}}
    {input 990 mshr_pipe_join_ok_p3 {}}
    {input 1420 mshr_pipe_lookup_p1 {7}}
    {input 1425 mshr_pipe_lookup_p1 {4 8-10}}
    {input 1430 mshr_pipe_lookup_p1 {0 13 15}}
    {input 1435 mshr_pipe_lookup_p1 {2 5 11}}
    {input 1440 mshr_pipe_lookup_p1 {12 14}}
    {input 1445 mshr_pipe_lookup_p1 {1 3}}
    {input 1455 mshr_pipe_lookup_p1 {6}}
    {input 1685 mshr_pipe_lookup_p1 {16}}
    {input 1715 mshr_pipe_lookup_p1 {17}}
    {input 1730 mshr_pipe_lookup_p1 {18}}
    {input 1770 mshr_pipe_lookup_p1 {19}}
    {input 1780 mshr_pipe_lookup_p1 {21}}
    {input 1825 mshr_pipe_lookup_p1 {20}}
    {input 1860 mshr_pipe_lookup_p1 {22}}
    {input 1220 part_flags {11}}
    {input 1225 part_flags {12}}
    {input 1235 part_flags {8}}
    {input 1240 part_flags {9-10}}
    {input 1245 part_flags {5}}
    {input 1265 part_flags {13}}
    {input 1275 part_flags {14}}
    {input 1280 part_flags {0 3 6}}
    {input 1285 part_flags {1}}
    {input 1290 part_flags {2 4}}
    {input 1305 part_flags {15}}
    {input 1320 part_flags {7}}
    {input 1465 part_flags {31}}
    {input 1470 part_flags {63}}
    {input 1475 part_flags {47}}
    {input 1480 part_flags {25 27 30 49}}
    {input 1485 part_flags {29 33 57 59}}
    {input 1490 part_flags {41 43 61}}
    {input 1495 part_flags {17 28 45}}
    {input 1500 part_flags {26 32 39}}
    {input 1505 part_flags {51}}
    {input 1510 part_flags {23-24 35 42 44}}
    {input 1515 part_flags {46 53}}
    {input 1520 part_flags {19 37}}
    {input 1525 part_flags {21 38 40 60 62}}
    {input 1530 part_flags {54-55 58}}
    {input 1535 part_flags {16}}
    {input 1540 part_flags {34}}
    {input 1545 part_flags {18 36 48 56}}
    {input 1555 part_flags {20 50}}
    {input 1565 part_flags {52}}
    {input 1575 part_flags {22}}
    {output 260 pipe_data_cmd_p3 {87}}
    {output 285 pipe_data_cmd_p3 {14}}
    {output 355 pipe_data_cmd_p3 {37 40 49-74}}
    {output 360 pipe_data_cmd_p3 {33-36 38-39}}
    {output 380 pipe_data_cmd_p3 {41-48}}
    {output 450 pipe_data_cmd_p3 {77}}
    {output 460 pipe_data_cmd_p3 {75}}
    {output 465 pipe_data_cmd_p3 {76}}
    {output 480 pipe_data_cmd_p3 {78}}
    {output 520 pipe_data_cmd_p3 {32}}
    {output 525 pipe_data_cmd_p3 {22}}
    {output 530 pipe_data_cmd_p3 {25 31}}
    {output 545 pipe_data_cmd_p3 {21 23}}
    {output 805 pipe_data_cmd_p3 {13 15 24}}
    {output 835 pipe_data_cmd_p3 {16}}
    {output 860 pipe_data_cmd_p3 {18}}
    {output 865 pipe_data_cmd_p3 {19}}
    {output 880 pipe_data_cmd_p3 {17}}
    {output 885 pipe_data_cmd_p3 {0 20}}
    {output 890 pipe_data_cmd_p3 {79-80 82-85}}
    {output 895 pipe_data_cmd_p3 {81}}
    {output 920 pipe_data_cmd_p3 {86}}
    {output 945 pipe_data_cmd_p3 {1-12}}
    {output 950 pipe_data_cmd_p3 {26-30}}
    {output 595 pipe_err_event {43-49 59-60 62-78 80-84}}
    {output 600 pipe_err_event {51-52 54-57 61}}
    {output 610 pipe_err_event {53}}
    {output 615 pipe_err_event {7 79}}
    {output 625 pipe_err_event {6 50}}
    {output 630 pipe_err_event {4}}
    {output 640 pipe_err_event {58}}
    {output 655 pipe_err_event {3}}
    {output 665 pipe_err_event {5}}
    {output 670 pipe_err_event {28}}
    {output 700 pipe_err_event {23-26}}
    {output 705 pipe_err_event {29}}
    {output 710 pipe_err_event {2}}
    {output 720 pipe_err_event {86}}
    {output 725 pipe_err_event {0 30}}
    {output 735 pipe_err_event {16-22 27 85}}
    {output 745 pipe_err_event {31}}
    {output 765 pipe_err_event {89}}
    {output 775 pipe_err_event {8-10}}
    {output 780 pipe_err_event {88}}
    {output 815 pipe_err_event {1}}
    {output 890 pipe_err_event {32-33 35-38}}
    {output 895 pipe_err_event {34}}
    {output 920 pipe_err_event {39}}
    {output 1020 pipe_err_event {11-15 40-42 87}}
    {output 1325 pipe_ingress_hold {}}
    {output 625 pipe_ingress_outcome_p3 {9}}
    {output 635 pipe_ingress_outcome_p3 {4}}
    {output 640 pipe_ingress_outcome_p3 {5}}
    {output 660 pipe_ingress_outcome_p3 {7}}
    {output 670 pipe_ingress_outcome_p3 {10}}
    {output 680 pipe_ingress_outcome_p3 {6}}
    {output 685 pipe_ingress_outcome_p3 {2-3}}
    {output 705 pipe_ingress_outcome_p3 {1}}
    {output 735 pipe_ingress_outcome_p3 {0}}
    {output 940 pipe_ingress_outcome_p3 {8}}
    {output 1050 pipe_ingress_outcome_p3 {16}}
    {output 1290 pipe_ingress_outcome_p3 {11}}
    {output 1295 pipe_ingress_outcome_p3 {15}}
    {output 1300 pipe_ingress_outcome_p3 {12}}
    {output 1305 pipe_ingress_outcome_p3 {13-14}}
    {output 305 pipe_maint_outcome_p3 {13}}
    {output 310 pipe_maint_outcome_p3 {8-12}}
    {output 320 pipe_maint_outcome_p3 {15}}
    {output 330 pipe_maint_outcome_p3 {14}}
    {output 425 pipe_maint_outcome_p3 {17}}
    {output 490 pipe_maint_outcome_p3 {7}}
    {output 570 pipe_maint_outcome_p3 {16}}
    {output 715 pipe_maint_outcome_p3 {18}}
    {output 725 pipe_maint_outcome_p3 {0}}
    {output 780 pipe_maint_outcome_p3 {1}}
    {output 800 pipe_maint_outcome_p3 {2}}
    {output 845 pipe_maint_outcome_p3 {3-6}}
    {output 915 pipe_maint_outcome_p3 {19}}
    {output 1615 pipe_mshr_check_p3 {0}}
    {output 1625 pipe_mshr_check_p3 {6 36}}
    {output 1630 pipe_mshr_check_p3 {32}}
    {output 1635 pipe_mshr_check_p3 {25 30-31 42}}
    {output 1640 pipe_mshr_check_p3 {10 22 24 37}}
    {output 1645 pipe_mshr_check_p3 {2-3 5 7 13 15 19 35}}
    {output 1650 pipe_mshr_check_p3 {1 4 8 27}}
    {output 1655 pipe_mshr_check_p3 {9 11-12 14 18 21 28 33-34 39-41}}
    {output 1660 pipe_mshr_check_p3 {17 20 26 29}}
    {output 1665 pipe_mshr_check_p3 {16 23 38}}
    {output 1750 pipe_mshr_check_p3 {47}}
    {output 1780 pipe_mshr_check_p3 {46}}
    {output 1785 pipe_mshr_check_p3 {48}}
    {output 1820 pipe_mshr_check_p3 {44}}
    {output 1825 pipe_mshr_check_p3 {45}}
    {output 1870 pipe_mshr_check_p3 {43}}
    {output 550 pipe_mshr_cmd_p3 {80}}
    {output 725 pipe_mshr_cmd_p3 {75}}
    {output 735 pipe_mshr_cmd_p3 {73}}
    {output 740 pipe_mshr_cmd_p3 {76 79}}
    {output 745 pipe_mshr_cmd_p3 {18 77}}
    {output 750 pipe_mshr_cmd_p3 {19 22 78}}
    {output 755 pipe_mshr_cmd_p3 {20 74}}
    {output 765 pipe_mshr_cmd_p3 {21}}
    {output 945 pipe_mshr_cmd_p3 {5-16}}
    {output 950 pipe_mshr_cmd_p3 {0-4}}
    {output 965 pipe_mshr_cmd_p3 {23 26-27}}
    {output 970 pipe_mshr_cmd_p3 {24-25 28-29}}
    {output 995 pipe_mshr_cmd_p3 {30}}
    {output 1010 pipe_mshr_cmd_p3 {36}}
    {output 1015 pipe_mshr_cmd_p3 {32-35 37 40 43 45 57 67}}
    {output 1020 pipe_mshr_cmd_p3 {31 38 49 60 64-66 72}}
    {output 1025 pipe_mshr_cmd_p3 {39 41-42 44 46-48 50-56 58-59 61-63 68-71}}
    {output 1090 pipe_mshr_cmd_p3 {17}}
    {output 1010 pipe_mshr_lookup_p1 {11 34 42}}
    {output 1015 pipe_mshr_lookup_p1 {26 31 35 41 44}}
    {output 1020 pipe_mshr_lookup_p1 {24 38-39}}
    {output 1025 pipe_mshr_lookup_p1 {14 30}}
    {output 1030 pipe_mshr_lookup_p1 {9 12-13 45}}
    {output 1035 pipe_mshr_lookup_p1 {15 22 25 28 33 37 48-49}}
    {output 1040 pipe_mshr_lookup_p1 {8 18 29 32 36 47}}
    {output 1045 pipe_mshr_lookup_p1 {17 20 46}}
    {output 1050 pipe_mshr_lookup_p1 {16 27}}
    {output 1055 pipe_mshr_lookup_p1 {19 40}}
    {output 1060 pipe_mshr_lookup_p1 {21 23 43}}
    {output 1070 pipe_mshr_lookup_p1 {10}}
    {output 1195 pipe_mshr_lookup_p1 {50}}
    {output 1320 pipe_mshr_lookup_p1 {5}}
    {output 1325 pipe_mshr_lookup_p1 {4}}
    {output 1330 pipe_mshr_lookup_p1 {1}}
    {output 1335 pipe_mshr_lookup_p1 {3 6}}
    {output 1340 pipe_mshr_lookup_p1 {2 7}}
    {output 1345 pipe_mshr_lookup_p1 {0}}
    {output 995 pipe_part_update_p3 {32 35}}
    {output 1005 pipe_part_update_p3 {33-34}}
    {output 1030 pipe_part_update_p3 {46}}
    {output 1045 pipe_part_update_p3 {43 45}}
    {output 1055 pipe_part_update_p3 {44}}
    {output 1060 pipe_part_update_p3 {42}}
    {output 1065 pipe_part_update_p3 {51}}
    {output 1085 pipe_part_update_p3 {37 41}}
    {output 1095 pipe_part_update_p3 {3-4 6 15 39-40}}
    {output 1100 pipe_part_update_p3 {12 38}}
    {output 1105 pipe_part_update_p3 {2 11}}
    {output 1110 pipe_part_update_p3 {9 13}}
    {output 1115 pipe_part_update_p3 {5 7 14}}
    {output 1120 pipe_part_update_p3 {10}}
    {output 1125 pipe_part_update_p3 {8}}
    {output 1130 pipe_part_update_p3 {0}}
    {output 1135 pipe_part_update_p3 {1}}
    {output 1175 pipe_part_update_p3 {27}}
    {output 1185 pipe_part_update_p3 {24}}
    {output 1190 pipe_part_update_p3 {28}}
    {output 1195 pipe_part_update_p3 {20 26}}
    {output 1200 pipe_part_update_p3 {21}}
    {output 1205 pipe_part_update_p3 {25}}
    {output 1210 pipe_part_update_p3 {22}}
    {output 1230 pipe_part_update_p3 {29}}
    {output 1235 pipe_part_update_p3 {30}}
    {output 1240 pipe_part_update_p3 {19}}
    {output 1245 pipe_part_update_p3 {18}}
    {output 1265 pipe_part_update_p3 {16 23 31}}
    {output 1275 pipe_part_update_p3 {17}}
    {output 1330 pipe_part_update_p3 {36}}
    {output 1430 pipe_part_update_p3 {49}}
    {output 1445 pipe_part_update_p3 {47}}
    {output 1450 pipe_part_update_p3 {50}}
    {output 1455 pipe_part_update_p3 {48}}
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
    {output 655 pipe_rsp_slot_release_p3 {}}
    {output 750 pipe_rsp_slot_reserve_p0 {}}
    {output 340 pipe_sampler_access_p3 {53}}
    {output 900 pipe_sampler_access_p3 {48-49}}
    {output 905 pipe_sampler_access_p3 {47 50}}
    {output 920 pipe_sampler_access_p3 {35-44}}
    {output 935 pipe_sampler_access_p3 {8}}
    {output 955 pipe_sampler_access_p3 {0-3 7}}
    {output 965 pipe_sampler_access_p3 {4-6 9-10}}
    {output 990 pipe_sampler_access_p3 {11-34}}
    {output 1100 pipe_sampler_access_p3 {45}}
    {output 1105 pipe_sampler_access_p3 {46 51}}
    {output 1135 pipe_sampler_access_p3 {52}}
    {output 1160 pipe_stall {}}
    {output 35 pipe_victim_req_p2 {196}}
    {output 270 pipe_victim_req_p2 {197}}
    {output 580 pipe_victim_req_p2 {195}}
    {output 870 pipe_victim_req_p2 {202}}
    {output 950 pipe_victim_req_p2 {188}}
    {output 960 pipe_victim_req_p2 {183 185}}
    {output 970 pipe_victim_req_p2 {176-177 182}}
    {output 975 pipe_victim_req_p2 {178 187}}
    {output 980 pipe_victim_req_p2 {4-5 12 14 180-181 189}}
    {output 985 pipe_victim_req_p2 {3 6 8 10 13 15 179 186}}
    {output 990 pipe_victim_req_p2 {0 7 9 190-191}}
    {output 995 pipe_victim_req_p2 {184}}
    {output 1000 pipe_victim_req_p2 {1-2 11}}
    {output 1050 pipe_victim_req_p2 {114 118 134 150 158}}
    {output 1055 pipe_victim_req_p2 {50 122 138}}
    {output 1060 pipe_victim_req_p2 {80 92 130 146 154 166}}
    {output 1065 pipe_victim_req_p2 {38 44 126 142 170 174}}
    {output 1070 pipe_victim_req_p2 {110}}
    {output 1075 pipe_victim_req_p2 {62}}
    {output 1080 pipe_victim_req_p2 {20 32 49 74 91}}
    {output 1085 pipe_victim_req_p2 {26 43 46 56 98 104 113 121 133 157}}
    {output 1090 pipe_victim_req_p2 {16 28 34 40 52 58 79 86 107 115 117 119 135}}
    {output 1095 pipe_victim_req_p2 {22 64 68 70 76 97 101 103 109 123 159 162-163 194}}
    {output 1100 pipe_victim_req_p2 {19 37 55 61 73 85 125 145 153 165}}
    {output 1105 pipe_victim_req_p2 {17 31 45 47 51 65 71 108 129 143 147 167 169 171 173 175}}
    {output 1110 pipe_victim_req_p2 {23 25 35 39 41 57 59 63 82 102 106 112 116 120 127 131-132 155 201}}
    {output 1115 pipe_victim_req_p2 {21 27 33 67 69 75 81 88 100 137 139 149 151 156 160 200}}
    {output 1120 pipe_victim_req_p2 {18 29 53 72 94 161}}
    {output 1125 pipe_victim_req_p2 {42 48 66 77 83 89 128 144 164}}
    {output 1130 pipe_victim_req_p2 {24 36 60 87 95 111 124 152 168 172}}
    {output 1135 pipe_victim_req_p2 {30 93 99 105 141 148}}
    {output 1140 pipe_victim_req_p2 {54 136 193 199}}
    {output 1145 pipe_victim_req_p2 {78 84 90}}
    {output 1150 pipe_victim_req_p2 {96 140}}
    {output 1160 pipe_victim_req_p2 {192 198}}
    {output 560 pipe_wbb_alloc_p3 {40}}
    {output 575 pipe_wbb_alloc_p3 {9 11 13-39}}
    {output 580 pipe_wbb_alloc_p3 {41}}
    {output 590 pipe_wbb_alloc_p3 {4}}
    {output 595 pipe_wbb_alloc_p3 {3 12}}
    {output 600 pipe_wbb_alloc_p3 {1 6 8 10}}
    {output 605 pipe_wbb_alloc_p3 {5}}
    {output 625 pipe_wbb_alloc_p3 {0 2 7}}
    {output 730 pipe_wbb_alloc_p3 {54}}
    {output 840 pipe_wbb_alloc_p3 {53}}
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
    {output 965 pipe_wbb_lookup_p1 {50}}
    {output 1450 pipe_wbb_lookup_p1 {34}}
    {output 1455 pipe_wbb_lookup_p1 {39}}
    {output 1460 pipe_wbb_lookup_p1 {31 33}}
    {output 1465 pipe_wbb_lookup_p1 {38 48}}
    {output 1470 pipe_wbb_lookup_p1 {8 17 20 22-25 30 37 40 42 46}}
    {output 1475 pipe_wbb_lookup_p1 {26 28-29 32 35 45}}
    {output 1480 pipe_wbb_lookup_p1 {10 12 47}}
    {output 1485 pipe_wbb_lookup_p1 {16 21 27 43-44}}
    {output 1490 pipe_wbb_lookup_p1 {9}}
    {output 1495 pipe_wbb_lookup_p1 {13-14 18-19 41}}
    {output 1500 pipe_wbb_lookup_p1 {36 49}}
    {output 1505 pipe_wbb_lookup_p1 {11 15}}
    {input 1215 pred_pipe_row_p2 {12}}
    {input 1220 pred_pipe_row_p2 {13}}
    {input 1345 pred_pipe_row_p2 {10-11}}
    {input 1355 pred_pipe_row_p2 {3-6}}
    {input 1395 pred_pipe_row_p2 {8-9}}
    {input 1405 pred_pipe_row_p2 {1-2 7}}
    {input 1420 pred_pipe_row_p2 {0}}
    {input 705 pred_srrip_force {}}
    {input 460 regs_pipe_commit_req {}}
    {input 875 rsp_pipe_partition_p1 {0}}
    {input 910 rsp_pipe_partition_p1 {1}}
    {input 940 rsp_pipe_partition_p1 {2}}
    {input 960 rsp_pipe_partition_p1 {3}}
    {input 555 rsp_pipe_slot_available {}}
    {input 170 victim_pipe_result_p3 {18}}
    {input 175 victim_pipe_result_p3 {13}}
    {input 180 victim_pipe_result_p3 {10}}
    {input 185 victim_pipe_result_p3 {8 19}}
    {input 195 victim_pipe_result_p3 {11 15}}
    {input 200 victim_pipe_result_p3 {16}}
    {input 205 victim_pipe_result_p3 {7}}
    {input 210 victim_pipe_result_p3 {4 14}}
    {input 220 victim_pipe_result_p3 {2}}
    {input 225 victim_pipe_result_p3 {17}}
    {input 230 victim_pipe_result_p3 {6}}
    {input 235 victim_pipe_result_p3 {9 24}}
    {input 240 victim_pipe_result_p3 {5}}
    {input 245 victim_pipe_result_p3 {12}}
    {input 935 victim_pipe_result_p3 {22}}
    {input 960 victim_pipe_result_p3 {21}}
    {input 965 victim_pipe_result_p3 {20}}
    {input 1030 victim_pipe_result_p3 {23}}
    {input 1045 victim_pipe_result_p3 {0}}
    {input 1050 victim_pipe_result_p3 {1}}
    {input 1220 victim_pipe_result_p3 {3}}
    {input 465 wake {3-4 19-20 35-36 51-52}}
    {input 470 wake {5-6 12 21-22 28 37-38 44 53-54 60}}
    {input 475 wake {14 30 46 62}}
    {input 480 wake {7-8 13 15-16 18 23-24 29 31-32 34 39-40 45 47-48 55-56 61 63-64}}
    {input 485 wake {9-10 17 25-27 33 41-43 49-50 57-59 65-66}}
    {input 490 wake {11}}
    {input 515 wake {118}}
    {input 520 wake {116}}
    {input 525 wake {84 115}}
    {input 530 wake {67 76 78-79 85-86 99-100 117 119 121}}
    {input 535 wake {77 80 83 101 120}}
    {input 540 wake {70 87-88 108}}
    {input 545 wake {68 89 102-104}}
    {input 550 wake {69 71 73 75 81 94 96 105 110-112 114 127}}
    {input 555 wake {74 92-93 95 109 113 122}}
    {input 560 wake {72 90 97 106-107}}
    {input 565 wake {91 124}}
    {input 570 wake {82 98 128-130}}
    {input 575 wake {125-126}}
    {input 600 wake {123}}
    {input 705 wake {1}}
    {input 910 wake {2}}
    {input 1480 wake {0}}
    {input 75 wbb_pipe_free {12}}
    {input 80 wbb_pipe_free {13}}
    {input 100 wbb_pipe_free {11 18-19 23}}
    {input 105 wbb_pipe_free {17}}
    {input 110 wbb_pipe_free {15-16 21-22}}
    {input 115 wbb_pipe_free {14 20}}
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
    {input 230 cfg {1-2}}
    {input 605 cfg {3}}
    {input 645 cfg {4}}
    {input 655 cfg {76}}
    {input 665 cfg {72 74 104-105 280}}
    {input 675 cfg {312}}
    {input 680 cfg {5 56 152}}
    {input 685 cfg {73 75 88-89 93 248}}
    {input 690 cfg {90 107 120-121 155-156 249 281}}
    {input 695 cfg {185 477 504 540}}
    {input 700 cfg {40 80 91-92 241 282 313 472}}
    {input 705 cfg {81 94 153 216 250-251 271-272 473}}
    {input 710 cfg {6 79 106 124 136 154 168 190 232-234 252-253 255 285 328 364 396 480}}
    {input 715 cfg {57 59-60 114 137 140 147 186 236-237 267 314 332 479 522-523}}
    {input 720 cfg {58 78 82 95-97 129 172 184 188 202 284 286 288 334 411 474-475 505 536-537}}
    {input 725 cfg {65 68 108 110 122-123 139 187 239-240 283 287 291 315 333 376 393 478}}
    {input 730 cfg {7 41 67 77 83 125 138 169 171 191-192 217 220-222 235 238 242 254 299 363 377 392 491 507 509-510 520-521 524 538}}
    {input 735 cfg {112 141 144-146 223 292 322 329 344-345 349 361-362 394 397-398 483 541}}
    {input 740 cfg {63 98-99 109 111 113 158-159 170 189 200-201 208 218 264 335 360 378 399 440 446 542}}
    {input 745 cfg {64 66 100 115 128 130-131 157 224 265 275 289-290 296 382-383 408 410 460 476 506}}
    {input 750 cfg {43 61 69 101 143 174-175 203-204 266 268 273-274 297 320-321 323 331 384 409 412 416 427 432 445 456-457 481 511 525 527 539}}
    {input 755 cfg {42 44 62 142 160 162 173 206 228 256 269-270 293 298 318 330 346 365-367 402 458 482 488-489 493 512 530}}
    {input 760 cfg {161 176 205 225 348 380-381 441 447 490 494 528 543 546}}
    {input 765 cfg {127 177 194 207 219 258 316 337-339 350-351 414-415 484 508 526 529 532 547-548}}
    {input 770 cfg {48 70 84 209 257 259 276 336 379 395 403 417 428 433 462}}
    {input 775 cfg {45 50 126 163 226 353-354 368-369 400 413 424-425 430-431 434 461}}
    {input 780 cfg {52 86 102 229 260 301-302 319 347 352 435 442 444 459 513 533}}
    {input 785 cfg {10 14 18 22 26 30 38 85 164 227 243-244 303-305 317 355 463-464 496 514}}
    {input 790 cfg {8 12 16 20 24 28 32 34 36 116 178 261 277 294 385 426 465 497-499 531}}
    {input 795 cfg {46 87 117 195-196 300 386 401 406 429 448-451 534 544}}
    {input 800 cfg {47 49 132 148 150 180-181 230 278 306 387 405 418 443 492 545}}
    {input 805 cfg {54 179 193 210-213 295 307 370 407 549}}
    {input 810 cfg {11 15 19 23 27 31 35 39 53 118 133 165 197 263 373-374 550}}
    {input 815 cfg {9 13 17 21 25 29 33 37 51 182 404 419}}
    {input 820 cfg {134 166 198 245 325 388-389 466-467 516 535}}
    {input 825 cfg {151 199 214 231 324 326 356 372 495}}
    {input 830 cfg {149 262 279 422 515}}
    {input 835 cfg {55 71 420 423 468 551}}
    {input 840 cfg {246 308 375 438 485 517}}
    {input 845 cfg {371 436-437 469 487}}
    {input 850 cfg {103 309 390 421 439 500-501}}
    {input 855 cfg {119 167 470}}
    {input 860 cfg {340 486 766-767 769 798-799 801}}
    {input 865 cfg {183 215 327 341 358 454 638-639 641 750-751 753 772 782-783 785 804}}
    {input 870 cfg {247 357 622-623 625 644 756 788}}
    {input 875 cfg {310 502 559 574-575 577 591 606-607 609 628 654-655 657 702-703 705 719 734-735 737}}
    {input 880 cfg {135 343 452 558 561 582 590 593 603-604 608 610 613-615 660 670-671 673 686-687 689 718 721 761 793}}
    {input 885 cfg {453 555-556 560 562 565-567 571-572 576 578 581 583 587-588 592 594 597-599 635-636 640 642 645-647 676 683-684 688 690 693-695 699-700 704 706 709-711 715-716 720 722 725-727 731-732 736 738 741-743 745 760 762-765 768 770-771 773-775 777 792 794-797 800 802-803 805-807}}
    {input 890 cfg {518 580 612 619-620 624 626 629-634 637 643 708 740 744 746-749 752 754-755 757-759 776 778-781 784 786-787 789-791}}
    {input 895 cfg {311 391 455 564 569 596 601 616-618 621 627 651-652 656 658 661-663 692 697 724 729}}
    {input 900 cfg {359 553 568 570 573 579 585 600 602 605 611 648-650 653 659 667-668 672 674 677-679 681 696 698 701 707 713 728 730 733 739}}
    {input 905 cfg {342 552 554 557 563 584 586 589 595 664-666 669 675 680 682 685 691 712 714 717 723}}
    {input 915 cfg {503}}
    {input 920 cfg {471}}
    {input 925 cfg {519}}
    {input 940 cfg {0}}
    {input 1220 part_flags {11}}
    {input 1225 part_flags {12}}
    {input 1235 part_flags {8}}
    {input 1240 part_flags {9-10}}
    {input 1245 part_flags {5}}
    {input 1265 part_flags {13}}
    {input 1275 part_flags {14}}
    {input 1280 part_flags {0 3 6}}
    {input 1285 part_flags {1}}
    {input 1290 part_flags {2 4}}
    {input 1305 part_flags {15}}
    {input 1320 part_flags {7}}
    {input 1465 part_flags {31}}
    {input 1470 part_flags {63}}
    {input 1475 part_flags {47}}
    {input 1480 part_flags {25 27 30 49}}
    {input 1485 part_flags {29 33 57 59}}
    {input 1490 part_flags {41 43 61}}
    {input 1495 part_flags {17 28 45}}
    {input 1500 part_flags {26 32 39}}
    {input 1505 part_flags {51}}
    {input 1510 part_flags {23-24 35 42 44}}
    {input 1515 part_flags {46 53}}
    {input 1520 part_flags {19 37}}
    {input 1525 part_flags {21 38 40 60 62}}
    {input 1530 part_flags {54-55 58}}
    {input 1535 part_flags {16}}
    {input 1540 part_flags {34}}
    {input 1545 part_flags {18 36 48 56}}
    {input 1555 part_flags {20 50}}
    {input 1565 part_flags {52}}
    {input 1575 part_flags {22}}
    {input 820 pipe_stall {}}
    {input 820 pipe_victim_req_p2 {192 198}}
    {input 830 pipe_victim_req_p2 {96 140}}
    {input 835 pipe_victim_req_p2 {78 90}}
    {input 840 pipe_victim_req_p2 {84 136 193}}
    {input 845 pipe_victim_req_p2 {30 54 93 99 105 141 199}}
    {input 850 pipe_victim_req_p2 {87 95 124 148 152 168 172}}
    {input 855 pipe_victim_req_p2 {24 36 42 48 60 66 77 83 89 111 128 144 164}}
    {input 860 pipe_victim_req_p2 {18 29 72 94 161}}
    {input 865 pipe_victim_req_p2 {27 33 53 67 81 88 100 137 149 160 200}}
    {input 870 pipe_victim_req_p2 {21 23 35 39 41 57 59 63 69 75 82 102 116 120 127 131 139 151 155-156 201}}
    {input 875 pipe_victim_req_p2 {17 25 31 45 47 51 65 106 108 112 129 132 147 167 169 171 173 175}}
    {input 880 pipe_victim_req_p2 {19 55 61 71 73 85 125 143 145 153 165}}
    {input 885 pipe_victim_req_p2 {22 37 70 76 97 103 109 162-163}}
    {input 890 pipe_victim_req_p2 {16 28 34 52 58 64 68 79 86 101 107 115 117 119 123 159 194}}
    {input 895 pipe_victim_req_p2 {26 40 43 46 56 104 113 121 133 135 157}}
    {input 900 pipe_victim_req_p2 {32 49 74 91 98}}
    {input 905 pipe_victim_req_p2 {20 62}}
    {input 910 pipe_victim_req_p2 {110}}
    {input 915 pipe_victim_req_p2 {38 44 126 170 174}}
    {input 920 pipe_victim_req_p2 {80 92 130 142 146 154 166}}
    {input 925 pipe_victim_req_p2 {50 138}}
    {input 930 pipe_victim_req_p2 {118 122 134 158}}
    {input 935 pipe_victim_req_p2 {114 150}}
    {input 980 pipe_victim_req_p2 {1}}
    {input 985 pipe_victim_req_p2 {2 11 184}}
    {input 990 pipe_victim_req_p2 {0 7 9 191}}
    {input 995 pipe_victim_req_p2 {3 6 10 13 15 179 186 190}}
    {input 1000 pipe_victim_req_p2 {4-5 8 12 14 180-181 189}}
    {input 1005 pipe_victim_req_p2 {178 187}}
    {input 1010 pipe_victim_req_p2 {176}}
    {input 1015 pipe_victim_req_p2 {177 182}}
    {input 1020 pipe_victim_req_p2 {183 185}}
    {input 1030 pipe_victim_req_p2 {188}}
    {input 1115 pipe_victim_req_p2 {202}}
    {input 1400 pipe_victim_req_p2 {195}}
    {input 1710 pipe_victim_req_p2 {197}}
    {input 1945 pipe_victim_req_p2 {196}}
    {output 765 victim_pipe_result_p3 {3}}
    {output 930 victim_pipe_result_p3 {1}}
    {output 935 victim_pipe_result_p3 {0}}
    {output 950 victim_pipe_result_p3 {23}}
    {output 1015 victim_pipe_result_p3 {20}}
    {output 1025 victim_pipe_result_p3 {21}}
    {output 1045 victim_pipe_result_p3 {22}}
    {output 1735 victim_pipe_result_p3 {12}}
    {output 1740 victim_pipe_result_p3 {5}}
    {output 1745 victim_pipe_result_p3 {9 24}}
    {output 1750 victim_pipe_result_p3 {6}}
    {output 1755 victim_pipe_result_p3 {17}}
    {output 1760 victim_pipe_result_p3 {2}}
    {output 1770 victim_pipe_result_p3 {14}}
    {output 1775 victim_pipe_result_p3 {4 7}}
    {output 1785 victim_pipe_result_p3 {11 15-16}}
    {output 1800 victim_pipe_result_p3 {8 10 19}}
    {output 1810 victim_pipe_result_p3 {13 18}}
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
    {input 1140 data_wbb_data_p5 {14 48-55}}
    {input 1145 data_wbb_data_p5 {8-13 15-47 56-71}}
    {input 1505 data_wbb_data_p5 {6}}
    {input 1510 data_wbb_data_p5 {436 441 456 513}}
    {input 1515 data_wbb_data_p5 {5 7 208 379 484 497 516}}
    {input 1520 data_wbb_data_p5 {0 370 384 402 417 432 437 448 463 500 515}}
    {input 1525 data_wbb_data_p5 {4 353 368 392 394 398 401 425 460 482 487 498 503 518}}
    {input 1530 data_wbb_data_p5 {202 210 270-271 334-335 337-338 378 393 396-397 400 445 457 464}}
    {input 1535 data_wbb_data_p5 {200-201 269 273 399 427 429 431 438 444 462 466 470 488 517}}
    {input 1540 data_wbb_data_p5 {264 322 369 426 430 435 442-443 446 458-459 461 465 476 489 492 502 504-505}}
    {input 1545 data_wbb_data_p5 {72 204-205 207 209 218 226 268 272 274 324 328-330 332-333 336 340 354-355 371-375 377 380-383 404 439 447 454 467 469 471-473 480 485-486 490 501 506 509-510 512 580}}
    {input 1550 data_wbb_data_p5 {115 119 129 131-132 182 192 265 323 386 403 418 434 449 474 477-478 483 491 493-494 496 499 507-508 511 519 579}}
    {input 1555 data_wbb_data_p5 {73-74 77-78 81-82 145 203 206 235 287-288 302-303 326 339 385 395 408 414 419 423 440 450 514 531 543 546 558 562 574 577-578 583}}
    {input 1560 data_wbb_data_p5 {76 79 130 133-134 161 176 178-179 186 219 234 250 266 278 284 309 321 325 341 345 349 352 356-357 361 363 376 405-407 410 422 428 453 455 475 495 528 581-582}}
    {input 1565 data_wbb_data_p5 {1-2 113-114 116-118 136-138 140-141 143-144 183 188 220 231 240 251 286 289 297 299 301 304 315 317-319 342 389-390 409 411-412 416 424 433 468 479 481 521 535-536 539-540 544 550-551 554-555 559 566-567 570-571 575}}
    {input 1570 data_wbb_data_p5 {142 146 177 185 187 189-190 213-215 222-223 225 228 230 239 242 244-248 252 256 259 261 282-283 313 331 343-344 346-348 350-351 358-360 362 364-367 522 524-525 529}}
    {input 1575 data_wbb_data_p5 {80 92 108 120 135 147 194 238 254-255 263 277 291-292 307 312 314 387-388 391 413 415 549}}
    {input 1580 data_wbb_data_p5 {124 181 217 221 224 229 232-233 249 257-258 260 267 281 296 298 327 520 533-534 538 548 553 564-565 569}}
    {input 1585 data_wbb_data_p5 {75 89 104 173-174 180 191 216 262 275 290 306 310}}
    {input 1590 data_wbb_data_p5 {93 107 123 148-149 151-152 156 162-163 165 172 193 195 198 211-212 227 236-237 241 243 253 305 420-421 451-452 527 537 541-542 552 556-557 560-561 568 572-573 576}}
    {input 1595 data_wbb_data_p5 {83 85 99 128 150 154-155 157-160 164 166 175 196-197 279 294-295 523 526 530 532 545 547 563}}
    {input 1600 data_wbb_data_p5 {3 84 86-88 90 94 97-98 100-103 105 109 112 121-122 125 139 153 168-171 184 199 280 293 308 311}}
    {input 1605 data_wbb_data_p5 {91 106 285 300 316 320}}
    {input 1610 data_wbb_data_p5 {167}}
    {input 1615 data_wbb_data_p5 {95 110 127 276}}
    {input 1620 data_wbb_data_p5 {96 111 126}}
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
    {input 1145 pipe_wbb_alloc_p3 {53}}
    {input 1255 pipe_wbb_alloc_p3 {54}}
    {input 1360 pipe_wbb_alloc_p3 {0 2 7}}
    {input 1380 pipe_wbb_alloc_p3 {1 5-6 8 10}}
    {input 1385 pipe_wbb_alloc_p3 {3}}
    {input 1390 pipe_wbb_alloc_p3 {4 12}}
    {input 1405 pipe_wbb_alloc_p3 {9 11 13-39 41}}
    {input 1420 pipe_wbb_alloc_p3 {40}}
    {input 475 pipe_wbb_lookup_p1 {15}}
    {input 480 pipe_wbb_lookup_p1 {11 36 49}}
    {input 485 pipe_wbb_lookup_p1 {13-14 18}}
    {input 490 pipe_wbb_lookup_p1 {9 19 41}}
    {input 495 pipe_wbb_lookup_p1 {16 27 43}}
    {input 500 pipe_wbb_lookup_p1 {10 12 21 44 47}}
    {input 505 pipe_wbb_lookup_p1 {26 28-29 32 35 45}}
    {input 510 pipe_wbb_lookup_p1 {8 17 20 22-23 25 30 37 40 42 46}}
    {input 515 pipe_wbb_lookup_p1 {24 38}}
    {input 520 pipe_wbb_lookup_p1 {33 48}}
    {input 525 pipe_wbb_lookup_p1 {31 39}}
    {input 530 pipe_wbb_lookup_p1 {34}}
    {input 1020 pipe_wbb_lookup_p1 {50}}
    {input 1070 pipe_wbb_lookup_p1 {0-1 3-7}}
    {input 1080 pipe_wbb_lookup_p1 {2}}
    {output 1275 wbb_any_free {}}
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
    {output 1865 wbb_pipe_free {14 20}}
    {output 1870 wbb_pipe_free {15 21-22}}
    {output 1875 wbb_pipe_free {16}}
    {output 1880 wbb_pipe_free {17-19}}
    {output 1885 wbb_pipe_free {11 23}}
    {output 1900 wbb_pipe_free {13}}
    {output 1905 wbb_pipe_free {12}}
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
    {output 1495 wbb_tracker_freed {6 8 22 24 38-40 46 54 56}}
    {output 1500 wbb_tracker_freed {4-5 7 10 12-15 20-21 23 26 28-31 36-37 42 44-45 47 52-53 55 58 60-63}}
    {output 1505 wbb_tracker_freed {11 27 43 59}}
    {output 1510 wbb_tracker_freed {2-3 9 18-19 25 34-35 41 50 57}}
    {output 1515 wbb_tracker_freed {0-1 16-17 32-33 48-49 51}}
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
